// ers_csee_chk: checker bound into ers_csee.
// Protocol of the four interfaces (ers_chk_vr); the errata and decision FIFOs are never written
// without room (the issue credits), the erasure-flag FIFO never written when full nor popped when
// empty; a result is taken only while the shadow set is free and never in a cycle a scan takes
// the shadow set; errata rows of a codeword come in order 0, 1, .. with last on the final row;
// decisions and errata rows come in the order of the results taken that are not skip tokens (a
// skip token gives neither); each decision is formed with the erasure flags of its own codeword
// and each skip token pops its own (the flag stream's codeword order); a codeword takes
// ceil(B/2) pair rows and the flag entry holding its last row is popped on its last pair row;
// the era_flags context is constant over a codeword (discard and last_cw may only rise); the
// decision fields are consistent (reason UNC_NONE exactly when ok, no errors counted when not
// ok). Parity of the flag FIFO: a decision carries ctx.discard exactly when its codeword had it
// or one of its flag entries failed its check; a report on perr exactly for each failed entry
// read for a codeword not already discarded (skip tokens included), one cycle after stage 2,
// with the entry's word and the job slot.
module ers_csee_chk
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    parameter int EF_DEPTH = 128,
    parameter int EF_CNT_W = 8
) (
    input logic                                            clk,
    input logic                                            rst,
    // loc (in)
    input logic                                            in_valid,
    input logic                                            in_ready,
    input logic        [(5*T_MAX+2)*SYM_W-1:0]             in_coef,
    input logic        [        2*CNT_W+2-1:0]             in_flags,
    input logic                                            in_skip,
    input cw_ctx_t                                         in_ctx,
    // era_flags
    input logic                                            f_valid,
    input logic                                            f_ready,
    input logic        [                P-1:0]             f_era,
    input logic                                            f_eof,
    input cw_ctx_t                                         f_ctx,
    // errata
    input logic                                            e_valid,
    input logic                                            e_ready,
    input logic        [           BEAT_W-1:0]             e_row,
    input logic        [          P*SYM_W-1:0]             e_val,
    input logic                                            e_last,
    input cw_ctx_t                                         e_ctx,
    // dec
    input logic                                            d_valid,
    input logic                                            d_ready,
    input logic                                            d_ok,
    input unc_reason_e                                     d_reason,
    input logic        [            CNT_W-1:0]             d_n_err,
    input logic        [            CNT_W-1:0]             d_n_era,
    input cw_ctx_t                                         d_ctx,
    // profile table (beats per codeword)
    input logic        [       N_PROFILES-1:0][BEAT_W-1:0] prof_beats,
    // internals: value scan and output FIFOs
    input logic                                            s2_valid,
    input logic                                            err_wr_ready,
    input logic                                            dec_wr,
    input logic                                            dec_wr_ready,
    input cw_ctx_t                                         dec_wr_ctx,
    input logic                                            sh_valid,
    input logic                                            load,
    input logic                                            v_start,
    input logic                                            d_start,
    // internals: decision scan and erasure-flag FIFO
    input logic                                            ds_issue,
    input logic                                            ds_last,
    input cw_ctx_t                                         ds_ctx,
    input logic                                            ds_d1_valid,
    input logic                                            ds_d1_last,
    input logic                                            ds_d1_skip,
    input logic                                            ef_wr_en,
    input logic                                            ef_pop,
    input logic                                            ef_rd_last,
    input logic        [         EF_CNT_W-1:0]             ef_count,
    // parity of the erasure-flag FIFO and its report (perr entry 0)
    input logic                                            ds_d1_first,
    input cw_ctx_t                                         ds_d1_ctx,
    input logic                                            ef_rd_perr,
    input logic        [         EF_CNT_W-1:0]             ef_rd_addr,
    input logic                                            perr_valid,
    input logic        [       PAR_ADDR_W-1:0]             perr_addr,
    input logic                                            perr_job,
    input logic        [            JOB_W-1:0]             perr_slot
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  // in_coef: sigma (T_MAX+1), gamma (2*T_MAX+1) and omega (2*T_MAX) coefficients.
  localparam int IN_W = (5 * T_MAX + 2) * SYM_W + 2 * CNT_W + 3 + $bits(cw_ctx_t);
  localparam int F_W = P + 1 + $bits(cw_ctx_t);
  localparam int E_W = BEAT_W + P * SYM_W + 1 + $bits(cw_ctx_t);
  localparam int D_W = 1 + $bits(unc_reason_e) + 2 * CNT_W + $bits(cw_ctx_t);
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  // Reference queues of codeword contexts, deeper than the codewords the unit can hold: up to
  // EF_DEPTH codewords of one entry each in the erasure-flag FIFO, a few with a result.
  localparam int REF_AW = $clog2(EF_DEPTH + 8);
  localparam int REF_DEPTH = 2 ** REF_AW;

  ers_chk_vr #(
      .W   (IN_W),
      .NAME("ers_csee.in")
  ) u_vr_in (
      .clk    (clk),
      .rst    (rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_coef, in_flags, in_skip, in_ctx})
  );
  ers_chk_vr #(
      .W   (F_W),
      .NAME("ers_csee.era_flags")
  ) u_vr_flags (
      .clk    (clk),
      .rst    (rst),
      .valid  (f_valid),
      .ready  (f_ready),
      .payload({f_era, f_eof, f_ctx})
  );
  ers_chk_vr #(
      .W   (E_W),
      .NAME("ers_csee.errata")
  ) u_vr_err (
      .clk    (clk),
      .rst    (rst),
      .valid  (e_valid),
      .ready  (e_ready),
      .payload({e_row, e_val, e_last, e_ctx})
  );
  ers_chk_vr #(
      .W   (D_W),
      .NAME("ers_csee.dec")
  ) u_vr_dec (
      .clk    (clk),
      .rst    (rst),
      .valid  (d_valid),
      .ready  (d_ready),
      .payload({d_ok, d_reason, d_n_err, d_n_era, d_ctx})
  );

  // ---------------------------------------------------------------- FIFOs and shadow set
  a_err_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) s2_valid |-> err_wr_ready)
  else $error("ers_csee: errata row issued without FIFO room");

  a_dec_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) dec_wr |-> dec_wr_ready)
  else $error("ers_csee: decision written without FIFO room");

  a_flag_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) ef_wr_en |-> ef_count < EF_CNT_W'(EF_DEPTH))
  else $error("ers_csee: erasure-flag FIFO written when full");

  a_flag_fifo_pop :
  assert property (@(posedge clk) disable iff (chk_off) ef_pop |-> ef_count != '0)
  else $error("ers_csee: erasure-flag FIFO popped when empty");

  a_flag_ready_room :
  assert property (@(posedge clk) disable iff (chk_off) f_ready |-> ef_count < EF_CNT_W'(EF_DEPTH))
  else $error("ers_csee: era_flags ready while the erasure-flag FIFO is full");

  a_in_ready_shadow :
  assert property (@(posedge clk) disable iff (chk_off) in_ready == !sh_valid)
  else $error("ers_csee: in.ready is not the free shadow set");

  a_load_start_excl :
  assert property (@(posedge clk) disable iff (chk_off) !(load && (v_start || d_start)))
  else $error("ers_csee: result taken while a scan takes the shadow set");

  // ---------------------------------------------------------------- errata row order
  logic [BEAT_W-1:0] exp_row;

  always_ff @(posedge clk) begin
    if (rst) exp_row <= '0;
    else if (e_valid && e_ready) exp_row <= e_last ? '0 : e_row + BEAT_W'(1);
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (chk_off) e_valid |-> e_row == exp_row)
  else $error("ers_csee: errata row %0d, expected %0d", e_row, exp_row);

  // ---------------------------------------------------------------- decision order
  // Contexts of the results taken that are not skip tokens (one queue read by the decisions,
  // one by the errata rows), and of the codewords of the flag stream (at their last beat), read
  // as the decision scan finishes each codeword, skip tokens included.
  cw_ctx_t              in_q      [REF_DEPTH];
  cw_ctx_t              flg_q     [REF_DEPTH];
  logic    [REF_AW-1:0] in_wp;
  logic    [REF_AW-1:0] in_rp;
  logic    [  REF_AW:0] in_n;
  logic    [REF_AW-1:0] er_rp;
  logic    [  REF_AW:0] er_n;
  logic    [REF_AW-1:0] flg_wp;
  logic    [REF_AW-1:0] flg_rp;
  logic    [  REF_AW:0] flg_n;
  logic                 in_take;
  logic                 in_push;
  logic                 d_take;
  logic                 e_cw_end;
  logic                 f_cw_end;
  logic                 ds_cw_end;

  assign in_take   = in_valid && in_ready;
  assign in_push   = in_take && !in_skip;
  assign d_take    = d_valid && d_ready;
  assign e_cw_end  = e_valid && e_ready && e_last;
  assign f_cw_end  = f_valid && f_ready && f_eof;
  assign ds_cw_end = ds_d1_valid && ds_d1_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_wp  <= '0;
      in_rp  <= '0;
      in_n   <= '0;
      er_rp  <= '0;
      er_n   <= '0;
      flg_wp <= '0;
      flg_rp <= '0;
      flg_n  <= '0;
    end else begin
      if (in_push) begin
        in_q[in_wp] <= in_ctx;
        in_wp <= in_wp + REF_AW'(1);
      end
      if (d_take) in_rp <= in_rp + REF_AW'(1);
      in_n <= in_n + (REF_AW + 1)'(in_push) - (REF_AW + 1)'(d_take);
      if (e_cw_end) er_rp <= er_rp + REF_AW'(1);
      er_n <= er_n + (REF_AW + 1)'(in_push) - (REF_AW + 1)'(e_cw_end);
      if (f_cw_end) begin
        flg_q[flg_wp] <= f_ctx;
        flg_wp <= flg_wp + REF_AW'(1);
      end
      if (ds_cw_end) flg_rp <= flg_rp + REF_AW'(1);
      flg_n <= flg_n + (REF_AW + 1)'(f_cw_end) - (REF_AW + 1)'(ds_cw_end);
    end
  end

  // The decision queue and the errata queue share the storage: the later reader of the two
  // must not be overtaken by the writer.
  a_ref_room :
  assert property (@(posedge clk) disable iff (chk_off) in_n < (REF_AW + 1)'(REF_DEPTH)
      && er_n < (REF_AW + 1)'(REF_DEPTH) && flg_n < (REF_AW + 1)'(REF_DEPTH))
  else $error("ers_csee: checker reference queue overflow");

  // ctx.discard may rise in the unit (a flag entry that failed its parity check).
  a_dec_order :
  assert property (@(posedge clk) disable iff (chk_off) d_valid |-> in_n != '0
      && d_ctx.slot == in_q[in_rp].slot && d_ctx.cw_idx == in_q[in_rp].cw_idx
      && d_ctx.prof == in_q[in_rp].prof && d_ctx.last_cw == in_q[in_rp].last_cw
      && (d_ctx.discard || !in_q[in_rp].discard))
  else $error("ers_csee: decision out of codeword order (codeword %0d)", d_ctx.cw_idx);

  // The value scan passes the context unchanged; a skip token never reaches it.
  a_err_order :
  assert property (@(posedge clk) disable iff (chk_off) e_valid |-> er_n != '0
      && e_ctx == in_q[er_rp])
  else $error("ers_csee: errata row of codeword %0d out of codeword order", e_ctx.cw_idx);

  // The codeword is identified by slot, index and profile: discard and last_cw may rise within
  // a codeword's beats (a codeword cut short by an error), so the flag stream's last beat and
  // the solver result may differ in them.
  a_dec_own_flags :
  assert property (@(posedge clk) disable iff (chk_off) dec_wr |-> flg_n != '0
      && dec_wr_ctx.slot == flg_q[flg_rp].slot && dec_wr_ctx.cw_idx == flg_q[flg_rp].cw_idx
      && dec_wr_ctx.prof == flg_q[flg_rp].prof)
  else
    $error(
        "ers_csee: decision of codeword %0d formed without its own erasure flags", dec_wr_ctx.cw_idx
    );

  // A skip token pops exactly its own codeword's flag entries and writes no decision.
  a_skip_own_flags :
  assert property (@(posedge clk) disable iff (chk_off) ds_cw_end && ds_d1_skip |-> flg_n != '0
      && ds_d1_ctx.slot == flg_q[flg_rp].slot && ds_d1_ctx.cw_idx == flg_q[flg_rp].cw_idx
      && ds_d1_ctx.prof == flg_q[flg_rp].prof && !dec_wr)
  else
    $error(
        "ers_csee: skip token of codeword %0d finished without its own erasure flags",
        ds_d1_ctx.cw_idx
    );

  // ---------------------------------------------------------------- pair rows per codeword
  logic [BEAT_W-1:0] prow_n;  // pair rows issued of the codeword in the decision scan
  logic [BEAT_W-1:0] exp_prows;

  assign exp_prows = (prof_beats[ds_ctx.prof[PI_W-1:0]] + BEAT_W'(1)) >> 1;

  always_ff @(posedge clk) begin
    if (rst) prow_n <= '0;
    else if (ds_issue) prow_n <= ds_last ? '0 : prow_n + BEAT_W'(1);
  end

  a_pair_rows :
  assert property (@(posedge clk) disable iff (chk_off) ds_issue && ds_last |->
      prow_n + BEAT_W'(1) == exp_prows)
  else
    $error(
        "ers_csee: codeword %0d decided after %0d pair rows, expected %0d",
        ds_ctx.cw_idx,
        prow_n + BEAT_W'(1),
        exp_prows
    );

  a_flag_last_row :
  assert property (@(posedge clk) disable iff (chk_off) ds_d1_valid |-> ef_rd_last == ds_d1_last)
  else $error("ers_csee: the flag entry of a codeword's last row is not on its last pair row");

  // ---------------------------------------------------------------- era_flags context
  logic    f_mid;  // a codeword's beats have started on era_flags
  cw_ctx_t f_ctx_q;

  always_ff @(posedge clk) begin
    if (rst) f_mid <= 1'b0;
    else if (f_valid && f_ready) f_mid <= !f_eof;
    if (f_valid && f_ready) f_ctx_q <= f_ctx;
  end

  // Constant within a codeword except discard and last_cw, which may only rise.
  a_flag_ctx :
  assert property (@(posedge clk) disable iff (chk_off) f_valid && f_mid |->
      f_ctx.slot == f_ctx_q.slot && f_ctx.cw_idx == f_ctx_q.cw_idx && f_ctx.prof == f_ctx_q.prof
      && (f_ctx.discard || !f_ctx_q.discard) && (f_ctx.last_cw || !f_ctx_q.last_cw))
  else $error("ers_csee: era_flags context changed within a codeword");

  // ---------------------------------------------------------------- flag FIFO parity
  logic                pe_acc_q;  // a flag entry of the codeword's earlier pair rows failed
  logic                pe_cur;
  logic                pe_rep_exp;  // the entry in stage 2 is to be reported
  logic                pe_rep_q;
  logic [EF_CNT_W-1:0] pe_addr_q;
  logic [   JOB_W-1:0] pe_slot_q;

  assign pe_cur = ef_rd_perr || (!ds_d1_first && pe_acc_q);
  assign pe_rep_exp = ds_d1_valid && ef_rd_perr && !ds_d1_ctx.discard;

  always_ff @(posedge clk) begin
    if (rst) begin
      pe_acc_q <= 1'b0;
      pe_rep_q <= 1'b0;
    end else begin
      if (ds_d1_valid) pe_acc_q <= pe_cur;
      pe_rep_q <= pe_rep_exp;
    end
    pe_addr_q <= ef_rd_addr;
    pe_slot_q <= ds_d1_ctx.slot;
  end

  a_dec_perr_discard :
  assert property (@(posedge clk) disable iff (chk_off) dec_wr |->
      dec_wr_ctx.discard == (ds_d1_ctx.discard || pe_cur))
  else
    $error(
        "ers_csee: decision discard %0d does not follow the flag parity of codeword %0d",
        dec_wr_ctx.discard,
        dec_wr_ctx.cw_idx
    );

  a_perr_report :
  assert property (@(posedge clk) disable iff (chk_off) perr_valid == pe_rep_q)
  else $error("ers_csee: flag FIFO parity report %0d, expected %0d", perr_valid, pe_rep_q);

  a_perr_fields :
  assert property (@(posedge clk) disable iff (chk_off) perr_valid |->
      perr_job && perr_addr == PAR_ADDR_W'(pe_addr_q) && perr_slot == pe_slot_q)
  else
    $error(
        "ers_csee: flag FIFO parity report of word %0d slot %0d, expected %0d slot %0d",
        perr_addr,
        perr_slot,
        pe_addr_q,
        pe_slot_q
    );

  // ---------------------------------------------------------------- decision fields
  a_dec_reason :
  assert property (@(posedge clk) disable iff (chk_off)
                   d_valid |-> (d_ok == (d_reason == UNC_NONE)))
  else $error("ers_csee: decision ok and reason disagree");

  a_dec_no_err_count :
  assert property (@(posedge clk) disable iff (chk_off) d_valid && !d_ok |-> d_n_err == '0)
  else $error("ers_csee: errors counted for an uncorrectable codeword");
endmodule
