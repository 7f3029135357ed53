// ers_rbd: rebuild unit. Takes the plain syndromes and erasure count of every decode-path
// codeword (syn, from the syndrome computer) and, in the same order, the erasure unit's output
// (in); every in transfer leaves, in order, as one kes transfer through one register stage.
// A rebuild codeword of the job whose constants (ers_rbd_const, once per job from its position
// list) are held runs through the value array (ers_rbd_mac) from its syndromes: e values and
// n-k-e spare errata syndromes. Eligible (not discarded, good list, the job's erasure count)
// with the spare syndromes zero, it is rebuilt: errata rows and a decision (ers_rbd_rows), and
// its in transfer leaves as a skip token. Every other codeword leaves unchanged (fallback).
// Verdicts wait in a FIFO for their in transfers. A rebuild codeword's syndromes wait for the
// constants of its job (ctx.slot); the next job's list is taken once the job's last codeword
// (ctx.last_cw) has passed the value array.
// Latency: kes.valid the cycle after the in handshake (later while the codeword waits in the
// skid entry for its verdict). Rebuilt codeword, R steps (max(1, ceil(e/4)); ceil((e+1)/4) when
// e < n-k): first errata row valid R+3 cycles after the syn handshake, decision R+2.
// Throughput: a codeword a cycle on either input when not a rebuild codeword; rebuild codewords
// every max(R, nrows) cycles (nrows = rows holding a position).
// Handshakes: valid/ready; syn.ready and in.ready are registers. jobfail (bad list) is pulsed
// before the constants become ready.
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
    // plain syndromes and erasure count, every decode-path codeword, stream order
          ers_synd_if.dst    syn,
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
  // Verdicts queued ahead of the in stream: the erasure unit's syndrome buffer, engine and
  // output register, this unit's in skid entry and the syndromes the fork gave this unit first.
  localparam int VQ_DEPTH = 8;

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
  sym_t   [   NE-1:0][       3:0] cm_a;
  sym_t   [   NE-1:0][       3:0] cm_b;
  sym_t   [   NE-1:0]             cc_a;
  sym_t   [   NE-1:0]             cc_b;
  sym_t   [   NE-1:0][       3:0] pm;
  sym_t   [   NE-1:0]             pc;
  logic                           cst_busy;
  logic                           cst_ready;
  logic                           cst_release;
  logic   [JOB_W-1:0]             cst_slot;
  logic                           cst_bad;
  field_e                         cst_fld;
  logic   [CNT_W-1:0]             cst_e;
  logic                           cst_unchecked;
  logic   [CNT_W-1:0]             cst_hcnt;
  logic   [   NE-1:0]             cst_lmask;
  logic   [   NE-1:0]             cst_cmask;
  sym_t   [   NE-1:0][    NE-1:0] cst_w;
  sym_t   [   NE-1:0]             cst_gr;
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
      .m_a          (cm_a),
      .m_b          (cm_b),
      .mc_a         (cc_a),
      .mc_b         (cc_b),
      .m_p          (pm),
      .mc_p         (pc),
      .cst_busy     (cst_busy),
      .cst_ready    (cst_ready),
      .cst_release  (cst_release),
      .cst_slot     (cst_slot),
      .cst_bad      (cst_bad),
      .cst_fld      (cst_fld),
      .cst_e        (cst_e),
      .cst_unchecked(cst_unchecked),
      .cst_hcnt     (cst_hcnt),
      .cst_lmask    (cst_lmask),
      .cst_cmask    (cst_cmask),
      .cst_w        (cst_w),
      .cst_gr       (cst_gr),
      .cst_c        (cst_c),
      .cst_rank     (cst_rank),
      .cst_lane     (cst_lane),
      .cst_rl       (cst_rl),
      .cst_nrows    (cst_nrows),
      .cst_ii       (cst_ii)
  );

  // ---------------------------------------------------------------- syndrome input
  logic s_fire;
  logic ss_valid;  // skid entry holds a codeword's syndromes
  sym_t [NE-1:0] ss_synd;
  logic [CNT_W-1:0] ss_n_era;
  cw_ctx_t ss_ctx;
  logic s_valid;  // candidate: the skid entry's codeword, else the one on syn
  logic s_go;  // the candidate is consumed (dropped, or loaded into the value array)
  logic s_ld;  // the candidate is loaded into the value array
  sym_t [NE-1:0] s_synd;
  logic [CNT_W-1:0] s_n_era;
  cw_ctx_t s_ctx;
  logic s_elig;
  logic cst_match;  // constants of the candidate's job are ready
  logic mac_ok;
  logic rel_pend;  // the job's last codeword loaded, constants not yet released
  logic mac_idle;
  logic fin_v;
  logic fin_take;
  logic fin_elig;
  logic fin_rebuilt;
  logic spare_nz;
  cw_ctx_t fin_ctx;
  sym_t [NE-1:0] mac_val;
  logic rows_free;
  logic [CNT_W-1:0] space;  // cycles until the next rebuild codeword may load
  logic [CNT_W-1:0] space_nx;
  logic ss_valid_nx;
  logic syn_ready_q;
  logic nochk;  // the job has no spare check (e = n-k): verdicts at the load
  logic vq_push;  // a verdict this cycle
  logic vq_push_rb;  // its value: rebuilt
  logic vq_wr;
  logic vq_wr_ready;
  logic vq_valid;
  logic vq_rd;
  logic vq_rebuilt;
  logic vq_h_valid;  // head verdict: the queue's, else the one pushed this cycle
  logic vq_h_rebuilt;
  logic vq_pop;
  logic [$clog2(VQ_DEPTH+1)-1:0] vq_count;

  // Input skid entry: syn.ready is a register (the entry is free and the spacing of rebuild
  // codewords is over), so the syndrome stream's fork never sees this unit's constants or array
  // state combinationally. Syndromes taken while they cannot move on (a rebuild codeword
  // waiting for its job's constants or the value array) wait in the entry; the candidate (the
  // entry's codeword, else the one offered on syn) is consumed in the cycle of s_go. Holding
  // syn.ready low during the spacing keeps a codeword's syndromes from being taken before the
  // array can load them (the handshake then marks the start of its latency); a decode codeword
  // behind a rebuild one waits at most that spacing, which is within the B beats between
  // codewords of the decode stream.
  assign ss_valid_nx = ss_valid ? !s_go : (s_fire && !s_go);

  always_comb begin
    space_nx = space;
    if (s_ld) space_nx = cst_ii - CNT_W'(1);
    else if (space != '0) space_nx = space - CNT_W'(1);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ss_valid    <= 1'b0;
      space       <= '0;
      syn_ready_q <= 1'b1;
    end else begin
      ss_valid    <= ss_valid_nx;
      space       <= space_nx;
      syn_ready_q <= !ss_valid_nx && (space_nx == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (s_fire && !s_go) begin
      ss_synd  <= syn.synd;
      ss_n_era <= syn.n_era;
      ss_ctx   <= syn.ctx;
    end
  end

  assign syn.ready = syn_ready_q;
  assign s_fire = syn.valid && syn_ready_q;
  assign s_valid = ss_valid || syn.valid;
  assign s_synd = ss_valid ? ss_synd : syn.synd;
  assign s_n_era = ss_valid ? ss_n_era : syn.n_era;
  assign s_ctx = ss_valid ? ss_ctx : syn.ctx;

  // Spacing of rebuild codewords (space_nx above): every codeword of a job has the same step
  // count and the same rows, so loading one every max(R, nrows) cycles lets each find the row
  // emitter free when its values are ready (no wait between the syn handshake and the first
  // row).

  assign cst_match = cst_ready && !rel_pend && (cst_slot == s_ctx.slot);
  assign nochk = (cst_cmask == '0);
  assign s_ld = s_valid && s_ctx.rebuild && cst_match && mac_ok && (space == '0) &&
                (!nochk || vq_wr_ready);
  assign s_go = s_valid && (!s_ctx.rebuild || s_ld);
  // Every rebuild codeword passes the array (its verdict keeps its place in the order); only an
  // eligible one can be rebuilt. An erasure count other than the job's covers overflow.
  assign s_elig = !s_ctx.discard && !cst_bad && (s_n_era == cst_e);

  // Release of the job constants: the last codeword loaded and the value array empty.
  assign cst_release = rel_pend && mac_idle;

  always_ff @(posedge clk) begin
    if (rst) begin
      rel_pend <= 1'b0;
    end else begin
      if (s_ld && s_ctx.last_cw) rel_pend <= 1'b1;
      else if (cst_release) rel_pend <= 1'b0;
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
      .cm_a    (cm_a),
      .cm_b    (cm_b),
      .cc_a    (cc_a),
      .cc_b    (cc_b),
      .pm      (pm),
      .pc      (pc),
      .w       (cst_w),
      .gr      (cst_gr),
      .vmask   (cst_lmask),
      .cmask   (cst_cmask),
      .cj      (cst_c),
      .e       (cst_e),
      .load_ok (mac_ok),
      .ld      (s_ld),
      .ld_s    (s_synd),
      .ld_hcnt (cst_hcnt),
      .ld_elig (s_elig),
      .ld_ctx  (s_ctx),
      .fin_v   (fin_v),
      .fin_take(fin_take),
      .fin_ctx (fin_ctx),
      .fin_elig(fin_elig),
      .spare_nz(spare_nz),
      .val     (mac_val),
      .idle    (mac_idle)
  );

  // A result leaves with its verdict queued for its in transfer, and, when rebuilt, into the
  // row emitter. A job with no spare check (e = n-k) has its verdicts at the load, from the
  // eligibility alone; every codeword in the array is of the held job, so either way the
  // verdicts are pushed in stream order.
  assign fin_rebuilt  = fin_elig && !spare_nz;
  assign fin_take     = fin_v && (nochk || vq_wr_ready) && (!fin_rebuilt || rows_free);
  assign vq_push      = nochk ? s_ld : fin_take;
  assign vq_push_rb   = nochk ? s_elig : fin_rebuilt;

  // ---------------------------------------------------------------- verdicts
  // One entry per rebuild codeword, in stream order. The syndromes of a codeword reach this
  // unit no later than a codeword after the erasure unit took them (the fork), and the erasure
  // unit holds a few codewords between its syndrome input and its output, so the queue runs
  // ahead of the in stream by a few entries; when it is full the array's results wait. The in
  // transfers of the queued codewords need nothing from this side, so that wait always ends.
  // A verdict pushed into the empty queue may be taken by its in transfer in the same cycle
  // (it is then not written).
  assign vq_h_valid   = vq_valid || vq_push;
  assign vq_h_rebuilt = vq_valid ? vq_rebuilt : vq_push_rb;
  assign vq_rd        = vq_pop && vq_valid;
  assign vq_wr        = vq_push && !(vq_pop && !vq_valid);

  ers_fifo #(
      .W    (1),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(vq_wr),
      .wr_ready(vq_wr_ready),
      .wr_data (vq_push_rb),
      .rd_valid(vq_valid),
      .rd_ready(vq_rd),
      .rd_data (vq_rebuilt),
      .count   (vq_count)
  );

  logic unused_vq_count;
  assign unused_vq_count = ^vq_count;

  // ---------------------------------------------------------------- in stream
  logic    kes_free;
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
  logic    rebuilt;

  // Input skid entry: in.ready is a register (the entry is free). A codeword taken while it
  // cannot move on (output register held, or a rebuild codeword whose verdict is not queued
  // yet) waits in the entry, and the entry's codeword goes first, so a codeword that need not
  // wait still leaves one cycle after its in handshake.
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
  assign c_go = c_valid && kes_free && (!c_ctx.rebuild || vq_h_valid);
  assign vq_pop = c_go && c_ctx.rebuild;
  assign rebuilt = c_ctx.rebuild && vq_h_rebuilt;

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

  // ---------------------------------------------------------------- rows and decision
  ers_rbd_rows #(
      .P    (P),
      .T_MAX(T_MAX)
  ) u_rows (
      .clk         (clk),
      .rst         (rst),
      .free        (rows_free),
      .ld          (fin_take && fin_rebuilt),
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
