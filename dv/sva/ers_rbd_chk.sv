// ers_rbd_chk: properties of the rebuild unit, bound into every ers_rbd instance.
// Handshakes: syn.ready, in.ready and plist.ready known. Order: one kes transfer per in
// transfer, in order, one register stage (kes holds exactly the last codeword taken, unchanged
// but for skip); skip only on a rebuild codeword that is not discarded, never on one of a
// failed list. Rebuilt codewords (verdicts of the value array, from the syndromes): the
// decisions, the first errata rows and the skip tokens come in the order of the verdicts, with
// the codeword's context; every rebuild codeword's in transfer finds the verdict of the same
// codeword (the syndrome and in streams in one order); each codeword's rows strictly
// ascending, within the codeword's beats and at most 2*T_MAX of them, with one context, the
// last one flagged. Decisions: ok, UNC_NONE, n_err 0, rbd, n_era of the codeword. Job fail:
// status BAD_LIST, one pulse per list, before any codeword of the job has left and never after
// a decision of the job. Constants: a rebuild codeword's syndromes are loaded only with the
// constants of its job ready; no list is taken while constants are held. Value array: loaded
// only when it can take a codeword, results taken only when present, the row emitter loaded
// only when free.
module ers_rbd_chk
  import ers_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    localparam int PIDX_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1
) (
    input logic                                     clk,
    input logic                                     rst,
    // handshakes
    input logic                                     in_valid,
    input logic                                     in_ready,
    input cw_ctx_t                                  in_ctx,
    input logic        [   2*T_MAX-1:0][ SYM_W-1:0] in_tsyn,
    input logic        [     CNT_W-1:0]             in_n_era,
    input logic                                     in_overflow,
    input logic                                     kes_valid,
    input logic                                     kes_ready,
    input cw_ctx_t                                  kes_ctx,
    input logic        [   2*T_MAX-1:0][ SYM_W-1:0] kes_tsyn,
    input logic        [     CNT_W-1:0]             kes_n_era,
    input logic                                     kes_skip,
    input logic                                     errata_valid,
    input logic                                     errata_ready,
    input logic        [    BEAT_W-1:0]             errata_row,
    input logic                                     errata_last,
    input cw_ctx_t                                  errata_ctx,
    input logic                                     dec_valid,
    input logic                                     dec_ready,
    input logic                                     dec_ok,
    input unc_reason_e                              dec_reason,
    input logic        [     CNT_W-1:0]             dec_n_err,
    input logic        [     CNT_W-1:0]             dec_n_era,
    input logic                                     dec_rbd,
    input cw_ctx_t                                  dec_ctx,
    input logic                                     jobfail_valid,
    input logic        [     JOB_W-1:0]             jobfail_slot,
    input cpl_status_e                              jobfail_status,
    input logic                                     plist_valid,
    input logic                                     plist_ready,
    input logic                                     plist_last,
    input logic        [     JOB_W-1:0]             plist_slot,
    // profile table
    input logic        [N_PROFILES-1:0][BEAT_W-1:0] prof_beats,
    // internals
    input logic                                     syn_ready,
    input logic                                     s_ld,
    input cw_ctx_t                                  s_ctx,
    input logic                                     rebuilt,         // a rebuilt verdict queued
    input cw_ctx_t                                  rebuilt_ctx,
    input logic                                     verdict,         // any verdict queued
    input cw_ctx_t                                  verdict_ctx,
    input logic                                     vq_pop,          // verdict taken by in
    input logic                                     vq_rebuilt,
    input logic                                     cst_ready,
    input logic        [     JOB_W-1:0]             cst_slot,
    input logic                                     mac_ld,
    input logic                                     mac_load_ok,
    input logic                                     fin_v,
    input logic                                     fin_take,
    input logic                                     rows_free
);
  localparam int ORD_DEPTH = 16;  // rebuilt codewords between their verdict and their outputs
  localparam int ORD_AW = $clog2(ORD_DEPTH);
  localparam int NE = 2 * T_MAX;

  // Checks run once a reset has been applied and released: before it the state is arbitrary.
  logic rst_seen;
  logic armed;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign armed = rst_seen && !rst;

  logic in_fire;
  logic kes_fire;
  logic errata_fire;
  logic dec_fire;
  logic pl_fire;
  assign in_fire     = in_valid && in_ready;
  assign kes_fire    = kes_valid && kes_ready;
  assign errata_fire = errata_valid && errata_ready;
  assign dec_fire    = dec_valid && dec_ready;
  assign pl_fire     = plist_valid && plist_ready;
  assign tok_fire    = kes_fire && kes_skip && kes_ctx.rebuild;

  // Last codeword taken (the register stage holds it until kes takes it).
  cw_ctx_t last_ctx;
  logic [2*T_MAX-1:0][SYM_W-1:0] last_tsyn;
  logic [CNT_W-1:0] last_n_era;
  logic held;  // a codeword taken and not yet passed on
  // Rebuilt codewords in order: contexts for the decisions and for the rows.
  cw_ctx_t rb_q[ORD_DEPTH];
  logic [ORD_AW-1:0] rb_wp;
  logic [ORD_AW-1:0] dec_rp;
  logic [ORD_AW-1:0] row_rp;
  logic [ORD_AW-1:0] tok_rp;
  logic [ORD_AW:0] dec_cnt;
  logic [ORD_AW:0] row_cnt;
  logic [ORD_AW:0] tok_cnt;
  // Verdicts of every rebuild codeword, in order, for the in stream.
  cw_ctx_t vd_q[ORD_DEPTH];
  logic [ORD_AW-1:0] vd_wp;
  logic [ORD_AW-1:0] vd_rp;
  logic [ORD_AW:0] vd_cnt;
  logic tok_fire;
  // Rows of the codeword being sent.
  logic in_cw;
  logic [BEAT_W-1:0] prev_row;
  cw_ctx_t row_ctx;
  logic [CNT_W:0] n_rows;
  // Per job slot: list failed, a codeword of the job left, a decision of the job given.
  logic [N_JOBS-1:0] failed;
  logic [N_JOBS-1:0] cw_out;
  logic [N_JOBS-1:0] dec_out;
  logic pl_in_list;  // between a job's first and last list transfer
  logic pl_first;
  logic [PIDX_W-1:0] row_pidx;

  assign pl_first = pl_fire && !pl_in_list;
  assign row_pidx = (N_PROFILES > 1) ? errata_ctx.prof[PIDX_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      held       <= 1'b0;
      rb_wp      <= '0;
      dec_rp     <= '0;
      row_rp     <= '0;
      dec_cnt    <= '0;
      row_cnt    <= '0;
      tok_rp     <= '0;
      tok_cnt    <= '0;
      vd_wp      <= '0;
      vd_rp      <= '0;
      vd_cnt     <= '0;
      in_cw      <= 1'b0;
      n_rows     <= '0;
      failed     <= '0;
      cw_out     <= '0;
      dec_out    <= '0;
      pl_in_list <= 1'b0;
    end else begin
      if (in_fire) held <= 1'b1;
      else if (kes_fire) held <= 1'b0;
      if (rebuilt) begin
        rb_q[rb_wp] <= rebuilt_ctx;
        rb_wp       <= rb_wp + ORD_AW'(1);
      end
      if (verdict) begin
        vd_q[vd_wp] <= verdict_ctx;
        vd_wp       <= vd_wp + ORD_AW'(1);
      end
      if (vq_pop) vd_rp <= vd_rp + ORD_AW'(1);
      vd_cnt <= vd_cnt + (ORD_AW + 1)'(verdict) - (ORD_AW + 1)'(vq_pop);
      if (dec_fire) dec_rp <= dec_rp + ORD_AW'(1);
      if (errata_fire && errata_last) row_rp <= row_rp + ORD_AW'(1);
      if (tok_fire) tok_rp <= tok_rp + ORD_AW'(1);
      dec_cnt <= dec_cnt + (ORD_AW + 1)'(rebuilt) - (ORD_AW + 1)'(dec_fire);
      row_cnt <= row_cnt + (ORD_AW + 1)'(rebuilt) - (ORD_AW + 1)'(errata_fire && errata_last);
      tok_cnt <= tok_cnt + (ORD_AW + 1)'(rebuilt) - (ORD_AW + 1)'(tok_fire);
      if (errata_fire) begin
        in_cw    <= !errata_last;
        prev_row <= errata_row;
        row_ctx  <= errata_ctx;
        n_rows   <= errata_last ? '0 : n_rows + (CNT_W + 1)'(1);
      end
      if (pl_fire) pl_in_list <= !plist_last;
      if (pl_first) begin
        failed[plist_slot]  <= 1'b0;
        cw_out[plist_slot]  <= 1'b0;
        dec_out[plist_slot] <= 1'b0;
      end
      if (jobfail_valid) failed[jobfail_slot] <= 1'b1;
      if (kes_fire && kes_ctx.rebuild) cw_out[kes_ctx.slot] <= 1'b1;
      if (dec_fire) dec_out[dec_ctx.slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      last_ctx   <= in_ctx;
      last_tsyn  <= in_tsyn;
      last_n_era <= in_n_era;
    end
  end

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(in_ready))
  else $error("ers_rbd: in.ready is X");

  a_syn_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(syn_ready))
  else $error("ers_rbd: syn.ready is X");

  a_plist_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(plist_ready))
  else $error("ers_rbd: plist.ready is X");

  a_kes_held :
  assert property (@(posedge clk) disable iff (!armed) kes_valid == held)
  else $error("ers_rbd: kes transfers differ from the codewords taken");

  a_in_one_stage :
  assert property (@(posedge clk) disable iff (!armed) in_fire |-> !held || kes_fire)
  else $error("ers_rbd: codeword taken while the register stage is full");

  a_kes_order :
  assert property (@(posedge clk) disable iff (!armed) kes_valid |->
                   kes_ctx == last_ctx && kes_tsyn == last_tsyn && kes_n_era == last_n_era)
  else $error("ers_rbd: kes transfer is not the codeword taken, unchanged");

  a_skip_rebuild :
  assert property (@(posedge clk) disable iff (!armed) kes_valid && kes_skip |->
                   kes_ctx.rebuild && !kes_ctx.discard && !failed[kes_ctx.slot])
  else $error("ers_rbd: skip token on a codeword that is not rebuilt");

  a_rb_depth :
  assert property (@(posedge clk) disable iff (!armed) int'(dec_cnt) <= ORD_DEPTH &&
                   int'(row_cnt) <= ORD_DEPTH && int'(tok_cnt) <= ORD_DEPTH &&
                   int'(vd_cnt) <= ORD_DEPTH)
  else $error("ers_rbd: more rebuilt codewords in flight than the order check holds");

  // The head verdict may be the one pushed in the same cycle (queue empty).
  a_verdict_match :
  assert property (@(posedge clk) disable iff (!armed) vq_pop |->
                   (vd_cnt != '0) ? (vd_q[vd_rp] == in_ctx) : (verdict && verdict_ctx == in_ctx))
  else $error("ers_rbd: in transfer of a rebuild codeword meets another codeword's verdict");

  a_tok_order :
  assert property (@(posedge clk) disable iff (!armed) tok_fire |->
                   tok_cnt != '0 && kes_ctx == rb_q[tok_rp])
  else $error("ers_rbd: skip token out of the order of the rebuilt verdicts");

  a_tok_rebuilt :
  assert property (@(posedge clk) disable iff (!armed) vq_pop && vq_rebuilt |-> !in_overflow)
  else $error("ers_rbd: rebuilt verdict for a codeword the erasure unit found overflowing");

  a_dec_order :
  assert property (@(posedge clk) disable iff (!armed) dec_valid |->
                   dec_cnt != '0 && dec_ctx == rb_q[dec_rp])
  else $error("ers_rbd: decision out of the order of the rebuilt codewords");

  a_dec_fields :
  assert property (@(posedge clk) disable iff (!armed) dec_valid |->
                   dec_ok && dec_reason == UNC_NONE && dec_n_err == '0 && dec_rbd &&
                   int'(dec_n_era) <= NE)
  else $error("ers_rbd: decision fields of a rebuilt codeword wrong");

  a_row_order :
  assert property (@(posedge clk) disable iff (!armed) errata_valid |->
                   row_cnt != '0 && errata_ctx == rb_q[row_rp])
  else $error("ers_rbd: errata rows out of the order of the rebuilt codewords");

  a_row_ascending :
  assert property (@(posedge clk) disable iff (!armed) errata_valid && in_cw |->
                   errata_row > prev_row && errata_ctx == row_ctx)
  else $error("ers_rbd: errata rows of a codeword not ascending");

  a_row_range :
  assert property (@(posedge clk) disable iff (!armed) errata_valid |->
                   errata_row < prof_beats[row_pidx])
  else $error("ers_rbd: errata row beyond the codeword's beats");

  a_row_count :
  assert property (@(posedge clk) disable iff (!armed) errata_valid |->
                   int'(n_rows) < NE - 1 || errata_last)
  else $error("ers_rbd: more than 2*T_MAX errata rows for one codeword");

  a_jobfail_status :
  assert property (@(posedge clk) disable iff (!armed) jobfail_valid |->
                   jobfail_status == CPL_BAD_LIST)
  else $error("ers_rbd: job fail status is not BAD_LIST");

  a_jobfail_once :
  assert property (@(posedge clk) disable iff (!armed) jobfail_valid |-> !failed[jobfail_slot])
  else $error("ers_rbd: second job fail for one list");

  a_jobfail_first :
  assert property (@(posedge clk) disable iff (!armed) jobfail_valid |->
                   !cw_out[jobfail_slot] && !dec_out[jobfail_slot] &&
                   !(kes_valid && kes_ctx.rebuild && kes_ctx.slot == jobfail_slot))
  else $error("ers_rbd: job fail after a codeword of the job left");

  a_dec_not_failed :
  assert property (@(posedge clk) disable iff (!armed) dec_valid |-> !failed[dec_ctx.slot])
  else $error("ers_rbd: decision for a job with a bad list");

  a_cst_wait :
  assert property (@(posedge clk) disable iff (!armed) s_ld |->
                   s_ctx.rebuild && cst_ready && cst_slot == s_ctx.slot)
  else $error("ers_rbd: rebuild codeword loaded without its job's constants");

  a_list_after_release :
  assert property (@(posedge clk) disable iff (!armed) plist_ready |-> !cst_ready)
  else $error("ers_rbd: list taken while constants are held");

  a_mac_load :
  assert property (@(posedge clk) disable iff (!armed) mac_ld |-> mac_load_ok)
  else $error("ers_rbd: value array loaded while busy");

  a_fin_take :
  assert property (@(posedge clk) disable iff (!armed) fin_take |-> fin_v && rows_free)
  else $error("ers_rbd: values taken that are not there, or rebuilt with the row emitter busy");
endmodule
