// ers_era_cap: erasure capture of the erasure unit. Takes the decode stream and writes the
// locator X = alpha^i of every erased lane (era = 1, lane_vld = 1; punctured placeholders
// included) into the root buffer, compacted: no variable multiplier, the lane locators come
// from prof.pos_top and fixed powers of alpha (constant multipliers per field).
//   C0 (input cycle): lane locators X_l = xb*alpha^(-l), xb = pos_top on the first beat and
//      xb*alpha^(-P) after each beat; exclusive prefix counts of the erased lanes.
//   C1: capacity cut (at most n-k positions are stored per codeword), buffer positions, counts;
//      on the last beat the codeword summary is queued for the modified-syndrome stage.
//   C2: bank-wise write of the compacted positions; on the last beat of a codeword with stored
//      positions its summary is queued for the locator build.
// Latency: a beat accepted in cycle c has its positions readable in cycle c+3; the summary of a
// codeword whose last beat is accepted in c is at the modified-syndrome stage in c+2.
// Handshakes: in.ready is a register. It is high only if the root buffer has room for P more
// positions beyond those claimed by accepted beats and both summary queues have room for every
// accepted last beat; once accepted a beat never stalls.
module ers_era_cap
  import ers_pkg::*;
  import ers_era_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_PROFILES = 8,
    parameter  int RB_ROWS    = 5,
    parameter  int R          = 2,
    parameter  int Q_DEPTH    = 4,
    localparam int LANE_W     = $clog2(P),
    localparam int ROW_W      = (RB_ROWS > 1) ? $clog2(RB_ROWS) : 1,
    localparam int RB_AW      = LANE_W + ROW_W,
    localparam int PC_W       = $clog2(P + 1),
    localparam int RD_W       = $clog2(R + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst,
    // decode stream
           ers_sym_if.dst                         in,
    // profile table
           ers_prof_if.user                       prof,
    // root buffer write ports (bank = entry mod P)
    output logic            [   P-1:0]            rb_we,
    output logic            [   P-1:0][ROW_W-1:0] rb_wrow,
    output logic            [   P-1:0][SYM_W-1:0] rb_wdata,
    output logic            [PC_W-1:0]            rb_wr_n,    // positions written this cycle
    output field_e                                rb_wr_fld,  // field of the last written codeword
    input  logic            [RD_W-1:0]            rb_rd_n,    // positions read by the locator build
    // codeword summaries to the modified-syndrome stage
    output logic                                  mq_valid,
    input  logic                                  mq_pop,
    output era_cw_t                               mq_data,
    // codeword summaries to the locator build
    output logic                                  bq_valid,
    input  logic                                  bq_pop,
    output era_bld_t                              bq_data
);
  localparam int NRB = RB_ROWS * P;
  localparam int CLM_W = $clog2(NRB + 1);
  localparam int PIDX_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  localparam int QC_W = $clog2(Q_DEPTH + 1);
  localparam int KS_LEVELS = $clog2(P);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  if (P < 2 || (1 << LANE_W) != P) begin : g_bad_p
    $fatal(1, "ers_era_cap: P must be a power of two, at least 2");
  end
  if (Q_DEPTH < 2) begin : g_bad_q
    $fatal(1, "ers_era_cap: Q_DEPTH must be at least 2");
  end
  if (NRB < 4 * T_MAX + P) begin : g_bad_rows
    $fatal(1, "ers_era_cap: RB_ROWS*P must hold 4*T_MAX+P positions");
  end

  // Constant factors alpha^(-e), 0 <= e <= P, of the lanes and the beat step, per field;
  // elaboration only, so left out of line coverage.
  // verilator coverage_off
  function automatic logic [P:0][SYM_W-1:0] inv_pows(input field_e fld);
    logic [P:0][SYM_W-1:0] c;
    for (int e = 0; e <= P; e++) begin
      c[e] = gf_alpha_pow(-e, fld);
    end
    return c;
  endfunction
  // verilator coverage_on

  localparam logic [P:0][SYM_W-1:0] INV_GF8 = inv_pows(FIELD_GF8);
  localparam logic [P:0][SYM_W-1:0] INV_GF10 = inv_pows(FIELD_GF10);

  // a * alpha^(-e) in the selected field: two constant multipliers and a field select.
  function automatic sym_t cmul_inv(input sym_t a, input int e, input field_e fld);
    return (fld == FIELD_GF10) ? gf_mul(a, INV_GF10[e], FIELD_GF10) :
        gf_mul(a, INV_GF8[e], FIELD_GF8);
  endfunction

  // ---------------------------------------------------------------- C0: input cycle
  logic                           in_fire;
  logic   [PIDX_W-1:0]            in_prof;
  field_e                         c0_fld;
  logic   [     P-1:0]            c0_flag;
  logic   [     P-1:0][ PC_W-1:0] c0_incl;  // inclusive prefix counts of erased lanes
  logic   [     P-1:0][ PC_W-1:0] c0_pre;  // exclusive prefix counts
  logic   [  PC_W-1:0]            c0_pc;  // erased lanes of the beat
  sym_t                           xb_q;  // locator of lane 0 of the next beat
  sym_t                           xb_cur;
  logic   [     P-1:0][SYM_W-1:0] c0_x;
  logic                           in_ready_q;

  assign in_fire  = in.valid && in_ready_q;
  assign in.ready = in_ready_q;

  if (N_PROFILES > 1) begin : g_prof_idx
    assign in_prof = in.ctx.prof[PIDX_W-1:0];
  end else begin : g_prof_one
    assign in_prof = '0;
  end

  assign c0_fld  = prof.cfg[in_prof].field;
  assign c0_flag = in.era & in.lane_vld;
  assign xb_cur  = in.sof ? prof.pos_top[in_prof] : xb_q;

  always_comb begin
    for (int l = 0; l < P; l++) c0_x[l] = cmul_inv(xb_cur, l, c0_fld);
  end

  // Parallel prefix (log2(P) adder levels) of the erased-lane flags.
  always_comb begin
    logic [P-1:0][PC_W-1:0] lvl;
    for (int l = 0; l < P; l++) lvl[l] = PC_W'(c0_flag[l]);
    for (int k = 0; k < KS_LEVELS; k++) begin
      for (int l = P - 1; l >= 0; l--) begin
        if (l >= (1 << k)) lvl[l] = lvl[l] + lvl[l-(1<<k)];
      end
    end
    c0_incl = lvl;
  end

  always_comb begin
    for (int l = 0; l < P; l++) c0_pre[l] = c0_incl[l] - PC_W'(c0_flag[l]);
  end
  assign c0_pc = c0_incl[P-1];

  always_ff @(posedge clk) begin
    if (in_fire) xb_q <= cmul_inv(xb_cur, P, c0_fld);
  end

  // ---------------------------------------------------------------- C1: capacity and position
  logic                           c1_valid;
  logic                           c1_sof;
  logic                           c1_eof;
  field_e                         c1_fld;
  logic    [CNT_W-1:0]            c1_nk;
  logic    [    P-1:0]            c1_flag;
  logic    [    P-1:0][ PC_W-1:0] c1_pre;
  logic    [ PC_W-1:0]            c1_pc;
  logic    [    P-1:0][SYM_W-1:0] c1_x;

  logic    [CNT_W-1:0]            room_q;  // positions the codeword may still store
  logic    [CNT_W-1:0]            nera_q;  // erasures counted so far, saturating
  logic    [CNT_W-1:0]            room_cur;
  logic    [CNT_W-1:0]            nera_cur;
  logic    [CNT_W-1:0]            room_nxt;
  logic    [CNT_W-1:0]            nera_nxt;
  logic    [  CNT_W:0]            nera_sum;
  logic    [CNT_W-1:0]            c1_nst;  // positions stored from this beat
  logic    [    P-1:0]            c1_keep;
  logic    [    P-1:0][RB_AW-1:0] c1_pos;
  logic    [RB_AW-1:0]            wp;  // next free root buffer entry
  logic    [  RB_AW:0]            wp_sum;
  logic    [RB_AW-1:0]            wp_nxt;
  logic                           mq_push;
  era_cw_t                        mq_wdata;

  always_ff @(posedge clk) begin
    if (in_fire) begin
      c1_sof  <= in.sof;
      c1_eof  <= in.eof;
      c1_fld  <= c0_fld;
      c1_nk   <= prof.nk[in_prof];
      c1_flag <= c0_flag;
      c1_pre  <= c0_pre;
      c1_pc   <= c0_pc;
      c1_x    <= c0_x;
    end
  end

  assign room_cur = c1_sof ? c1_nk : room_q;
  assign nera_cur = c1_sof ? '0 : nera_q;
  assign c1_nst   = (CNT_W'(c1_pc) < room_cur) ? CNT_W'(c1_pc) : room_cur;
  assign room_nxt = room_cur - c1_nst;
  assign nera_sum = {1'b0, nera_cur} + (CNT_W + 1)'(c1_pc);
  assign nera_nxt = nera_sum[CNT_W] ? CNT_MAX : nera_sum[CNT_W-1:0];

  // Buffer entry of each erased lane: wp plus its rank, wrapped at NRB.
  always_comb begin
    logic [RB_AW:0] sum;
    for (int l = 0; l < P; l++) begin
      c1_keep[l] = c1_flag[l] && (CNT_W'(c1_pre[l]) < room_cur);
      sum        = {1'b0, wp} + (RB_AW + 1)'(c1_pre[l]);
      c1_pos[l]  = (sum >= (RB_AW + 1)'(NRB)) ? RB_AW'(sum - (RB_AW + 1)'(NRB)) : sum[RB_AW-1:0];
    end
  end

  assign wp_sum = {1'b0, wp} + (RB_AW + 1)'(c1_nst);
  assign wp_nxt   = (wp_sum >= (RB_AW + 1)'(NRB)) ? RB_AW'(wp_sum - (RB_AW + 1)'(NRB))
                                                  : wp_sum[RB_AW-1:0];

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      room_q <= room_nxt;
      nera_q <= nera_nxt;
    end
  end

  // Summary for the modified-syndrome stage, queued with the codeword's last beat.
  assign mq_push           = c1_valid && c1_eof;
  assign mq_wdata.n_root   = c1_nk - room_nxt;
  assign mq_wdata.n_era    = nera_nxt;
  assign mq_wdata.overflow = (nera_nxt > c1_nk);
  assign mq_wdata.fld      = c1_fld;
  assign mq_wdata.nk       = c1_nk;

  // ---------------------------------------------------------------- C2: root buffer write
  logic                            c2_valid;
  logic                            c2_eof;
  field_e                          c2_fld;
  logic     [CNT_W-1:0]            c2_nroot;
  logic     [ PC_W-1:0]            c2_nst;
  logic     [    P-1:0]            c2_keep;
  logic     [    P-1:0][RB_AW-1:0] c2_pos;
  logic     [    P-1:0][SYM_W-1:0] c2_x;
  logic                            bq_push;
  era_bld_t                        bq_wdata;

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      c2_eof   <= c1_eof;
      c2_fld   <= c1_fld;
      c2_nroot <= c1_nk - room_nxt;
      c2_nst   <= PC_W'(c1_nst);
      c2_keep  <= c1_keep;
      c2_pos   <= c1_pos;
      c2_x     <= c1_x;
    end
  end

  // Bank b takes the kept lane whose entry falls in bank b: the entries of one beat are
  // consecutive, so at most one lane matches (P at most, fewer than NRB).
  always_comb begin
    logic sel;
    for (int b = 0; b < P; b++) begin
      rb_we[b]    = 1'b0;
      rb_wrow[b]  = '0;
      rb_wdata[b] = '0;
      for (int l = 0; l < P; l++) begin
        sel         = c2_valid && c2_keep[l] && (c2_pos[l][LANE_W-1:0] == LANE_W'(b));
        rb_we[b]    = rb_we[b] | sel;
        rb_wrow[b]  = rb_wrow[b] | (sel ? c2_pos[l][RB_AW-1:LANE_W] : '0);
        rb_wdata[b] = rb_wdata[b] | (sel ? c2_x[l] : '0);
      end
    end
  end

  assign rb_wr_n         = c2_valid ? c2_nst : '0;
  assign bq_push         = c2_valid && c2_eof && (c2_nroot != '0);
  assign bq_wdata.n_root = c2_nroot;
  assign bq_wdata.fld    = c2_fld;

  always_ff @(posedge clk) begin
    if (c2_valid) rb_wr_fld <= c2_fld;
  end

  // ---------------------------------------------------------------- summary queues
  logic [QC_W-1:0] mq_count;
  logic [QC_W-1:0] bq_count;
  logic [     1:0] unused_wr_ready;  // always high: in.ready reserves the entries

  ers_fifo #(
      .W    ($bits(era_cw_t)),
      .DEPTH(Q_DEPTH)
  ) u_mq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(mq_push),
      .wr_ready(unused_wr_ready[0]),
      .wr_data (mq_wdata),
      .rd_valid(mq_valid),
      .rd_ready(mq_pop),
      .rd_data (mq_data),
      .count   (mq_count)
  );

  ers_fifo #(
      .W    ($bits(era_bld_t)),
      .DEPTH(Q_DEPTH)
  ) u_bq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(bq_push),
      .wr_ready(unused_wr_ready[1]),
      .wr_data (bq_wdata),
      .rd_valid(bq_valid),
      .rd_ready(bq_pop),
      .rd_data (bq_data),
      .count   (bq_count)
  );

  // ---------------------------------------------------------------- flow control
  // claim: root buffer entries written and not yet read, plus the erased lanes of accepted
  // beats not yet written. Releases (lanes dropped by the capacity cut of C1, registered in
  // C2; entries read by the locator build, registered in rd_n_q) reduce the claim one cycle
  // late, as queue pops do through the counts: the claim is never below the occupancy, and
  // neither the claim nor in.ready waits on the reader's stall chain (output ready, hold
  // register release, build stall, read issue). in.valid arrives late in the cycle (the fork at
  // the top level), so the accepted beat enters only through the final select.
  localparam int HEAD_W = CLM_W + 1;
  logic [ CLM_W-1:0] claim;
  logic [ CLM_W-1:0] claim_nxt;
  logic [ CLM_W-1:0] claim_rel;  // claim less the releases
  logic [  PC_W-1:0] c2_rel;  // lanes that C1 dropped (no room in the codeword)
  logic [  RD_W-1:0] rd_n_q;  // entries read by the locator build in the previous cycle
  logic [HEAD_W-1:0] headroom;  // NRB - P - claim, negative when over
  logic [  QC_W : 0] mq_base;
  logic [  QC_W : 0] bq_base;
  logic              ok_idle;
  logic              ok_fire;

  always_ff @(posedge clk) begin
    if (c1_valid) c2_rel <= PC_W'(CNT_W'(c1_pc) - c1_nst);
  end

  // The releases come from registers; the accepted beat's count (prefix tree on the input
  // flags) is added last.
  assign claim_rel = claim - (c2_valid ? CLM_W'(c2_rel) : '0) - CLM_W'(rd_n_q);
  assign claim_nxt = in_fire ? claim_rel + CLM_W'(c0_pc) : claim_rel;
  assign headroom = HEAD_W'(NRB - P) - HEAD_W'(claim);

  // Summary entries held or queued next cycle (pops ignored), plus last beats in C1 still to
  // be queued for the build queue; one more last beat must fit.
  assign mq_base = (QC_W + 1)'(mq_count) + (QC_W + 1)'(mq_push);
  assign bq_base = (QC_W + 1)'(bq_count) + (QC_W + 1)'(bq_push) + (QC_W + 1)'(c1_valid && c1_eof);

  assign ok_idle = !headroom[HEAD_W-1] && (mq_base < (QC_W + 1)'(Q_DEPTH)) &&
                   (bq_base < (QC_W + 1)'(Q_DEPTH));
  assign ok_fire = !headroom[HEAD_W-1] && (HEAD_W'(c0_pc) <= headroom) &&
                   (mq_base + (QC_W + 1)'(in.eof) < (QC_W + 1)'(Q_DEPTH)) &&
                   (bq_base + (QC_W + 1)'(in.eof) < (QC_W + 1)'(Q_DEPTH));

  always_ff @(posedge clk) begin
    if (rst) begin
      c1_valid   <= 1'b0;
      c2_valid   <= 1'b0;
      wp         <= '0;
      claim      <= '0;
      rd_n_q     <= '0;
      in_ready_q <= 1'b0;
    end else begin
      c1_valid <= in_fire;
      c2_valid <= c1_valid;
      if (c1_valid) wp <= wp_nxt;
      claim      <= claim_nxt;
      rd_n_q     <= rb_rd_n;
      in_ready_q <= in_fire ? ok_fire : ok_idle;
    end
  end
endmodule
