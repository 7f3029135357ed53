// ers_era: erasure unit. Captures the erasure positions of each codeword from the decode stream,
// builds the erasure locator Gamma(x) = prod (1 - X_j x) (in reversed form) at ROOTS_PER_CYCLE
// = 2 roots per cycle from the first captured root on, and once the syndromes are in forms the
// errata syndromes Q = coefficients e..e+(n-k)-1 of S*Gamma for the solver; the build of one
// codeword overlaps the errata-syndrome step of the previous one. Submodules: ers_era_cap
// (compaction of up to P positions a beat), ers_era_rb (root buffer in flops), ers_era_bld
// (reader, pair terms, locator build and hold register), ers_era_mod (syndrome buffer,
// errata-syndrome engine, bypass, output). e = 0 forwards S in one cycle (Q = S, Gamma = 1);
// e > n-k sets overflow.
// Latency, from the last beat's handshake in cycle c with the syndromes at c+2: e = 0: out.valid
// at c+3 (one cycle after the syndrome handshake). e > 0: at c+5+r+ceil(min(e,n-k)/R), r >= 1
// the cycle after c+2 in which the codeword's last root pair is read (r = 1 when the reader has
// caught up with the capture).
// Throughput: initiation interval at most max(B, ceil((n-k)/ROOTS_PER_CYCLE)) cycles for every
// e, B = beats per codeword.
// Handshakes: in.ready and synd.ready are registers. The decode stream reaches this unit and the
// syndrome computer through an eager fork, so the syndromes of a codeword may arrive before its
// last beat; they wait in the syndrome buffer. out is valid/ready from the output register.
module ers_era
  import ers_pkg::*;
  import ers_era_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    parameter int ROOTS_PER_CYCLE = 2
) (
    input logic            clk,
    input logic            rst,
    // decode stream (eager fork with the syndrome computer and the codeword buffer)
          ers_sym_if.dst   in,
    // syndromes of the codeword
          ers_synd_if.dst  synd,
    // profile table
          ers_prof_if.user prof,
    // solver input
          ers_kes_if.src   out
);
  localparam int R = ROOTS_PER_CYCLE;
  localparam int RB_ROWS = (4 * T_MAX + P - 1) / P + 1;
  localparam int LANE_W = $clog2(P);
  localparam int ROW_W = (RB_ROWS > 1) ? $clog2(RB_ROWS) : 1;
  localparam int RB_AW = LANE_W + ROW_W;
  localparam int PC_W = $clog2(P + 1);
  localparam int RD_W = $clog2(R + 1);
  // Codeword summaries in flight per summary queue: every codeword between its last beat and
  // its errata-syndrome start (about 11 cycles for n-k erasures) holds an entry. At P = 32 a
  // short codeword is two beats, so four entries would throttle the input below the initiation
  // interval when the queues fill; eight cover it. P <= 16 keeps four.
  localparam int Q_DEPTH = (P > 16) ? 8 : 4;

  if (P < 2 || (1 << LANE_W) != P) begin : g_bad_p
    $fatal(1, "ers_era: P must be a power of two, at least 2");
  end
  if (T_MAX < 1 || 2 * T_MAX > (1 << CNT_W) - 2) begin : g_bad_t
    $fatal(1, "ers_era: 2*T_MAX must lie in 2..%0d", (1 << CNT_W) - 2);
  end
  if (N_PROFILES < 1 || N_PROFILES > (1 << PROF_W)) begin : g_bad_prof
    $fatal(1, "ers_era: N_PROFILES must lie in 1..%0d", 1 << PROF_W);
  end
  if (R != 2) begin : g_bad_r
    $fatal(1, "ers_era: ROOTS_PER_CYCLE must be 2");
  end

  logic     [      P-1:0]            rb_we;
  logic     [      P-1:0][ROW_W-1:0] rb_wrow;
  logic     [      P-1:0][SYM_W-1:0] rb_wdata;
  logic     [   PC_W-1:0]            rb_wr_n;
  field_e                            rb_wr_fld;
  logic     [   RD_W-1:0]            rb_rd_n;
  logic     [  RB_AW-1:0]            rb_ra0;
  logic     [  RB_AW-1:0]            rb_ra1;
  sym_t                              rb_rd0;
  sym_t                              rb_rd1;
  logic                              mq_valid;
  logic                              mq_pop;
  era_cw_t                           mq_data;
  logic                              bq_valid;
  logic                              bq_pop;
  era_bld_t                          bq_data;
  logic                              gh_valid;
  logic     [2*T_MAX-1:0][SYM_W-1:0] gh;
  logic                              gh_release;

  ers_era_cap #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .RB_ROWS   (RB_ROWS),
      .R         (R),
      .Q_DEPTH   (Q_DEPTH)
  ) u_cap (
      .clk      (clk),
      .rst      (rst),
      .in       (in),
      .prof     (prof),
      .rb_we    (rb_we),
      .rb_wrow  (rb_wrow),
      .rb_wdata (rb_wdata),
      .rb_wr_n  (rb_wr_n),
      .rb_wr_fld(rb_wr_fld),
      .rb_rd_n  (rb_rd_n),
      .mq_valid (mq_valid),
      .mq_pop   (mq_pop),
      .mq_data  (mq_data),
      .bq_valid (bq_valid),
      .bq_pop   (bq_pop),
      .bq_data  (bq_data)
  );

  ers_era_rb #(
      .P      (P),
      .RB_ROWS(RB_ROWS)
  ) u_rb (
      .clk  (clk),
      .we   (rb_we),
      .wrow (rb_wrow),
      .wdata(rb_wdata),
      .ra0  (rb_ra0),
      .ra1  (rb_ra1),
      .rd0  (rb_rd0),
      .rd1  (rb_rd1)
  );

  ers_era_bld #(
      .P      (P),
      .T_MAX  (T_MAX),
      .RB_ROWS(RB_ROWS),
      .R      (R)
  ) u_bld (
      .clk       (clk),
      .rst       (rst),
      .rb_wr_n   (rb_wr_n),
      .rb_wr_fld (rb_wr_fld),
      .rb_ra0    (rb_ra0),
      .rb_ra1    (rb_ra1),
      .rb_rd0    (rb_rd0),
      .rb_rd1    (rb_rd1),
      .rb_rd_n   (rb_rd_n),
      .bq_valid  (bq_valid),
      .bq_pop    (bq_pop),
      .bq_data   (bq_data),
      .gh_valid  (gh_valid),
      .gh        (gh),
      .gh_release(gh_release)
  );

  ers_era_mod #(
      .T_MAX(T_MAX),
      .R    (R)
  ) u_mod (
      .clk       (clk),
      .rst       (rst),
      .synd      (synd),
      .mq_valid  (mq_valid),
      .mq_pop    (mq_pop),
      .mq_data   (mq_data),
      .gh_valid  (gh_valid),
      .gh        (gh),
      .gh_release(gh_release),
      .out       (out)
  );
endmodule
