// ers_rbd: rebuild unit. Between the erasure unit and the solver bank: every in transfer leaves,
// in order, as one kes transfer through one register stage. Not a rebuild codeword, a codeword
// of a bad list, a discarded one, or one whose spare errata syndromes Q_0..Q_(n-k-e-1) are not
// all zero (fallback) leaves unchanged; a rebuilt one leaves as a skip token and its e values
// come from the value array (ers_rbd_mac) as errata rows and a decision (ers_rbd_rows).
// The job constants (ers_rbd_const) are computed once per rebuild job from its position list;
// a rebuild codeword waits until those of its job (ctx.slot) are ready; the next job's list is
// taken once the job's last codeword (ctx.last_cw) has passed the value array.
// Latency: kes.valid the cycle after the in handshake (later only while the codeword waits in
// the input skid entry). Rebuilt codeword, R = max(1, ceil(e/4)):
// first errata row valid R+3 cycles after the in handshake, decision R+2 cycles after.
// Throughput: a codeword a cycle when not rebuilt; rebuilt codewords every max(R, nrows)
// cycles at least (nrows = rows holding a position). Constants: see ers_rbd_const.
// Handshakes: valid/ready; in.ready is a register (the input skid entry is free).
// jobfail (bad list) is pulsed when the constants become ready, before any codeword of the job
// is taken.
module ers_rbd
  import ers_pkg::*;
#(
    parameter int P          = 16,
    parameter int T_MAX      = 16,
    parameter int N_PROFILES = 8,
    parameter int NL         = 8
) (
    input logic              clk,
    input logic              rst,
    // profile table (cfg: field, n, k, fcr, punct; nk; pad z)
          ers_prof_if.user   prof,
    // position lists of rebuild jobs, from the packer
          ers_plist_if.dst   plist,
    // erasure unit output, every decode-path codeword, stream order
          ers_kes_if.dst     in,
    // to the solver bank: pass-through, fallback, and skip tokens
          ers_kes_if.src     kes,
    // errata rows of rebuilt codewords (sparse, ascending rows)
          ers_errata_if.src  errata,
    // decisions of rebuilt codewords
          ers_dec_if.src     dec,
    // bad list: out of range or repeated position -> CPL_BAD_LIST
          ers_jobfail_if.src jobfail
);
  localparam int NE = 2 * T_MAX;
  localparam int LANE_W = $clog2(P);
  localparam int ROW_W = $clog2(1024 / P);
  localparam int RK_W = (NE > 1) ? $clog2(NE) : 1;
  localparam int NR_W = $clog2(NE + 1);

  if (NL < 1) begin : g_bad_nl
    $fatal(1, "ers_rbd: NL must be at least 1");
  end
  if (P < 2 || (1 << LANE_W) != P || P > 512) begin : g_bad_p
    $fatal(1, "ers_rbd: P must be a power of two in 2..512");
  end
  if (T_MAX < 1 || NE > (1 << CNT_W) - 4) begin : g_bad_t
    $fatal(1, "ers_rbd: T_MAX must lie in 1..%0d", ((1 << CNT_W) - 4) / 2);
  end
  if (N_PROFILES < 1 || N_PROFILES > (1 << PROF_W)) begin : g_bad_prof
    $fatal(1, "ers_rbd: N_PROFILES must lie in 1..%0d", 1 << PROF_W);
  end

  // ---------------------------------------------------------------- constants engine
  sym_t   [   NE-1:0]             ca_a;
  sym_t   [   NE-1:0]             ca_b;
  sym_t   [   NE-1:0]             cb_a;
  sym_t   [   NE-1:0]             cb_b;
  sym_t   [   NE-1:0]             cc_a;
  sym_t   [   NE-1:0]             cc_b;
  sym_t   [   NE-1:0]             pa;
  sym_t   [   NE-1:0]             pb;
  sym_t   [   NE-1:0]             pc;
  logic                           cst_busy;
  logic                           cst_ready;
  logic                           cst_release;
  logic   [JOB_W-1:0]             cst_slot;
  logic                           cst_bad;
  field_e                         cst_fld;
  logic   [CNT_W-1:0]             cst_e;
  logic                           cst_unchecked;
  logic   [   NE-1:0]             cst_spare;
  logic   [CNT_W-1:0]             cst_hsh;
  logic   [CNT_W-1:0]             cst_hcnt;
  logic   [   NE-1:0]             cst_lmask;
  sym_t   [   NE-1:0]             cst_xi;
  sym_t   [   NE-1:0]             cst_xi2;
  sym_t   [   NE-1:0]             cst_xi3;
  sym_t   [   NE-1:0]             cst_xi4;
  sym_t   [   NE-1:0]             cst_c;
  logic   [   NE-1:0][  RK_W-1:0] cst_rank;
  logic   [   NE-1:0][LANE_W-1:0] cst_lane;
  logic   [   NE-1:0][ ROW_W-1:0] cst_rl;
  logic   [ NR_W-1:0]             cst_nrows;
  logic   [CNT_W-1:0]             cst_ii;

  ers_rbd_const #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES),
      .NL        (NL)
  ) u_const (
      .clk          (clk),
      .rst          (rst),
      .prof         (prof),
      .plist        (plist),
      .jobfail      (jobfail),
      .ma_a         (ca_a),
      .ma_b         (ca_b),
      .mb_a         (cb_a),
      .mb_b         (cb_b),
      .mc_a         (cc_a),
      .mc_b         (cc_b),
      .ma_p         (pa),
      .mb_p         (pb),
      .mc_p         (pc),
      .cst_busy     (cst_busy),
      .cst_ready    (cst_ready),
      .cst_release  (cst_release),
      .cst_slot     (cst_slot),
      .cst_bad      (cst_bad),
      .cst_fld      (cst_fld),
      .cst_e        (cst_e),
      .cst_unchecked(cst_unchecked),
      .cst_spare    (cst_spare),
      .cst_hsh      (cst_hsh),
      .cst_hcnt     (cst_hcnt),
      .cst_lmask    (cst_lmask),
      .cst_xi       (cst_xi),
      .cst_xi2      (cst_xi2),
      .cst_xi3      (cst_xi3),
      .cst_xi4      (cst_xi4),
      .cst_c        (cst_c),
      .cst_rank     (cst_rank),
      .cst_lane     (cst_lane),
      .cst_rl       (cst_rl),
      .cst_nrows    (cst_nrows),
      .cst_ii       (cst_ii)
  );

  // ---------------------------------------------------------------- input decision
  logic    kes_free;
  logic    cst_match;  // constants of this codeword's job are ready
  logic    mac_ok;
  logic    in_fire;
  logic    sk_valid;  // skid entry holds a codeword
  sym_t    [NE-1:0] sk_tsyn;
  sym_t    [NE:0] sk_gamma;
  logic    [CNT_W-1:0] sk_n_era;
  logic    sk_overflow;
  logic    sk_skip;
  cw_ctx_t sk_ctx;
  logic    c_valid;  // candidate: the skid entry's codeword, else the one on in
  logic    c_go;  // the candidate moves into the output register
  sym_t    [NE-1:0] c_tsyn;
  sym_t    [NE:0] c_gamma;
  logic    [CNT_W-1:0] c_n_era;
  logic    c_overflow;
  logic    c_skip;
  cw_ctx_t c_ctx;
  logic    spare_nz;  // a spare errata syndrome is not zero
  logic    rebuilt;
  logic    rel_pend;  // the job's last codeword taken, constants not yet released
  logic    mac_idle;
  logic    fin_v;
  logic    fin_take;
  cw_ctx_t fin_ctx;
  sym_t    [NE-1:0] mac_val;
  logic    rows_free;
  logic    [CNT_W-1:0] space;  // cycles until the next rebuilt codeword may load

  // Spacing of rebuilt codewords: every codeword of a job has the same Horner step count and
  // the same rows, so loading one every max(R, nrows) cycles lets each find the row emitter
  // free when its values are ready (no wait between the in handshake and the first row).
  always_ff @(posedge clk) begin
    if (rst) begin
      space <= '0;
    end else if (c_go && rebuilt) begin
      space <= cst_ii - CNT_W'(1);
    end else if (space != '0) begin
      space <= space - CNT_W'(1);
    end
  end

  // Input skid entry: in.ready is a register (the entry is free), so the erasure unit never
  // sees the solver bank's ready or this unit's constants state combinationally. A codeword
  // taken while it cannot move on (output register held, or a rebuild codeword waiting for its
  // job's constants, the value array or its spacing) waits in the entry, and the entry's
  // codeword goes first. The candidate (the entry's codeword, else the one offered on in) moves
  // into the output register in the cycle of c_go, so a codeword that need not wait still
  // leaves one cycle after its in handshake.
  always_ff @(posedge clk) begin
    if (rst) begin
      sk_valid <= 1'b0;
    end else if (sk_valid) begin
      sk_valid <= !c_go;
    end else begin
      sk_valid <= in_fire && !c_go;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !c_go) begin
      sk_tsyn     <= in.tsyn;
      sk_gamma    <= in.gamma;
      sk_n_era    <= in.n_era;
      sk_overflow <= in.overflow;
      sk_skip     <= in.skip;
      sk_ctx      <= in.ctx;
    end
  end

  assign in.ready = !sk_valid;
  assign in_fire = in.valid && !sk_valid;
  assign c_valid = sk_valid || in.valid;
  assign c_tsyn = sk_valid ? sk_tsyn : in.tsyn;
  assign c_gamma = sk_valid ? sk_gamma : in.gamma;
  assign c_n_era = sk_valid ? sk_n_era : in.n_era;
  assign c_overflow = sk_valid ? sk_overflow : in.overflow;
  assign c_skip = sk_valid ? sk_skip : in.skip;
  assign c_ctx = sk_valid ? sk_ctx : in.ctx;

  assign kes_free = !kes.valid || kes.ready;
  assign cst_match = cst_ready && !rel_pend && (cst_slot == c_ctx.slot);
  assign c_go = c_valid && kes_free && (!c_ctx.rebuild || (cst_match && mac_ok && space == '0));

  always_comb begin
    spare_nz = 1'b0;
    for (int i = 0; i < NE; i++) begin
      if (cst_spare[i] && c_tsyn[i] != '0) spare_nz = 1'b1;
    end
  end

  assign rebuilt = c_ctx.rebuild && !c_ctx.discard && !cst_bad && !c_overflow &&
                   (c_n_era == cst_e) && !spare_nz;

  // Release of the job constants: the last codeword taken and the value array empty.
  assign cst_release = rel_pend && mac_idle;

  always_ff @(posedge clk) begin
    if (rst) begin
      rel_pend <= 1'b0;
    end else begin
      if (c_go && c_ctx.rebuild && c_ctx.last_cw) rel_pend <= 1'b1;
      else if (cst_release) rel_pend <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- output register
  always_ff @(posedge clk) begin
    if (rst) begin
      kes.valid <= 1'b0;
    end else begin
      if (c_go) kes.valid <= 1'b1;
      else if (kes.ready) kes.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (c_go) begin
      kes.tsyn     <= c_tsyn;
      kes.gamma    <= c_gamma;
      kes.n_era    <= c_n_era;
      kes.overflow <= c_overflow;
      kes.skip     <= rebuilt || c_skip;
      kes.ctx      <= c_ctx;
    end
  end

  // ---------------------------------------------------------------- value array
  ers_rbd_mac #(
      .T_MAX(T_MAX)
  ) u_mac (
      .clk     (clk),
      .rst     (rst),
      .fld     (cst_fld),
      .cph     (cst_busy),
      .ca_a    (ca_a),
      .ca_b    (ca_b),
      .cb_a    (cb_a),
      .cb_b    (cb_b),
      .cc_a    (cc_a),
      .cc_b    (cc_b),
      .pa      (pa),
      .pb      (pb),
      .pc      (pc),
      .xi      (cst_xi),
      .xi2     (cst_xi2),
      .xi3     (cst_xi3),
      .xi4     (cst_xi4),
      .cj      (cst_c),
      .load_ok (mac_ok),
      .ld      (c_go && rebuilt),
      .ld_q    (c_tsyn),
      .ld_hsh  (cst_hsh),
      .ld_hcnt (cst_hcnt),
      .ld_ctx  (c_ctx),
      .fin_v   (fin_v),
      .fin_take(fin_take),
      .fin_ctx (fin_ctx),
      .val     (mac_val),
      .idle    (mac_idle)
  );

  // ---------------------------------------------------------------- rows and decision
  assign fin_take = fin_v && rows_free;

  ers_rbd_rows #(
      .P    (P),
      .T_MAX(T_MAX)
  ) u_rows (
      .clk         (clk),
      .rst         (rst),
      .free        (rows_free),
      .ld          (fin_take),
      .ld_val      (mac_val),
      .ld_lmask    (cst_lmask),
      .ld_rank     (cst_rank),
      .ld_lane     (cst_lane),
      .ld_rl       (cst_rl),
      .ld_nrows    (cst_nrows),
      .ld_e        (cst_e),
      .ld_unchecked(cst_unchecked),
      .ld_ctx      (fin_ctx),
      .errata      (errata),
      .dec         (dec)
  );
endmodule
