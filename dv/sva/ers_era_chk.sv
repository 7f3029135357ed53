// ers_era_chk: properties of the erasure unit, bound into every ers_era instance.
// Order: the syndrome input carries the codewords in the order of their last beats at the
// decode input (either may come first: the decode stream reaches this unit and the syndrome
// computer through an eager fork), and results leave in the order of the syndromes.
// Handshakes: in.ready and synd.ready known. Occupancy and counts: root buffer claim and
// written entries within its size, reads within the written entries, summary queues within
// their depth, never pushed when full nor popped when empty; the reader's count within the
// codeword's stored positions; the engine's group count within the codeword's groups; legal
// engine state. The Gamma hold register is loaded only when free or freed in that cycle,
// released only when full, and full while the engine runs; the output register is loaded only
// when free or read in that cycle, from one source at a time. Result: gamma[0] = 1; overflow
// exactly when e > n-k; without overflow gamma has degree e (zero above, nonzero at e) and
// tsyn is zero at and above n-k.
module ers_era_chk
  import ers_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    parameter int NRB = 80,
    parameter int CLM_W = 7,
    parameter int AV_W = 7,
    parameter int RD_W = 2,
    parameter int Q_DEPTH = 4,
    parameter int QC_W = 3,
    parameter int ST_W = 2,
    parameter int N_STATES = 3,  // ers_era_mod states MOD_IDLE, MOD_RUN, MOD_HOLD
    parameter int ST_RUN = 1,  // encoding of MOD_RUN
    localparam int PIDX_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1
) (
    input logic                                clk,
    input logic                                rst,
    // handshakes
    input logic                                in_valid,
    input logic                                in_ready,
    input logic                                in_eof,
    input cw_ctx_t                             in_ctx,
    input logic                                synd_valid,
    input logic                                synd_ready,
    input cw_ctx_t                             synd_ctx,
    input logic                                out_valid,
    input logic                                out_ready,
    input cw_ctx_t                             out_ctx,
    input logic    [     2*T_MAX:0][SYM_W-1:0] out_gamma,
    input logic    [   2*T_MAX-1:0][SYM_W-1:0] out_tsyn,
    input logic    [     CNT_W-1:0]            out_n_era,
    input logic                                out_overflow,
    // profile table
    input logic    [N_PROFILES-1:0][CNT_W-1:0] prof_nk,
    // root buffer
    input logic    [     CLM_W-1:0]            claim,
    input logic    [      AV_W-1:0]            avail,
    input logic    [      RD_W-1:0]            rb_rd_n,
    // summary queues
    input logic                                mq_push,
    input logic                                mq_wr_ready,
    input logic                                mq_valid,
    input logic                                mq_pop,
    input logic    [      QC_W-1:0]            mq_count,
    input logic                                bq_push,
    input logic                                bq_wr_ready,
    input logic                                bq_valid,
    input logic                                bq_pop,
    input logic    [      QC_W-1:0]            bq_count,
    input logic    [     CNT_W-1:0]            bq_n_root,
    // locator build reader
    input logic    [     CNT_W-1:0]            rd_cons,
    // Gamma hold register and engine
    input logic                                gh_valid,
    input logic                                gh_load,
    input logic                                gh_release,
    input logic                                mod_ld,
    input logic    [      ST_W-1:0]            mod_state,
    input logic    [     CNT_W-1:0]            mod_cnt,
    input logic    [     CNT_W-1:0]            mod_ngrp,
    // output register
    input logic                                mod_out,
    input logic                                byp_sin,
    input logic                                byp_syn
);
  // Codewords between the last input beat and the output: at most the summary queue's depth
  // waiting for syndromes, plus those in the engine and the output register (8 at Q_DEPTH = 4,
  // 16 at 8; a power of two, the pointers wrap).
  localparam int ORD_DEPTH = 2 * Q_DEPTH;
  localparam int ORD_AW = $clog2(ORD_DEPTH);
  localparam int N_COEF = 2 * T_MAX + 1;

  // Order references: contexts of accepted last beats and of accepted syndromes, each indexed
  // by its own arrival count; the later of the two arrivals of a codeword compares them.
  cw_ctx_t                  eof_q                                                 [ORD_DEPTH];
  cw_ctx_t                  syn_q                                                 [ORD_DEPTH];
  logic        [ORD_AW-1:0] eof_wp;
  logic        [ORD_AW-1:0] syn_wp;
  logic        [ORD_AW-1:0] out_rp;
  logic signed [ORD_AW+1:0] lead;  // last beats accepted minus syndromes accepted
  logic        [  ORD_AW:0] out_cnt;  // syndromes accepted and not yet output
  logic                     in_eof_fire;
  logic                     synd_fire;
  logic                     out_fire;
  logic        [PIDX_W-1:0] out_pidx;
  logic        [ CNT_W-1:0] out_nk;
  logic                     gamma_deg_ok;
  logic                     tsyn_high_zero;

  // Checks run once a reset has been applied and released: before it the state is arbitrary.
  logic                     rst_seen;
  logic                     armed;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign armed       = rst_seen && !rst;

  assign in_eof_fire = in_valid && in_ready && in_eof;
  assign synd_fire   = synd_valid && synd_ready;
  assign out_fire    = out_valid && out_ready;
  assign out_pidx    = (N_PROFILES > 1) ? out_ctx.prof[PIDX_W-1:0] : '0;
  assign out_nk      = prof_nk[out_pidx];

  always_ff @(posedge clk) begin
    if (rst) begin
      eof_wp  <= '0;
      syn_wp  <= '0;
      out_rp  <= '0;
      lead    <= '0;
      out_cnt <= '0;
    end else begin
      if (in_eof_fire) begin
        eof_q[eof_wp] <= in_ctx;
        eof_wp        <= eof_wp + ORD_AW'(1);
      end
      if (synd_fire) begin
        syn_q[syn_wp] <= synd_ctx;
        syn_wp        <= syn_wp + ORD_AW'(1);
      end
      if (out_fire) out_rp <= out_rp + ORD_AW'(1);
      lead    <= lead + $signed((ORD_AW + 2)'(in_eof_fire)) - $signed((ORD_AW + 2)'(synd_fire));
      out_cnt <= out_cnt + (ORD_AW + 1)'(synd_fire) - (ORD_AW + 1)'(out_fire);
    end
  end

  always_comb begin
    gamma_deg_ok   = (int'(out_n_era) < N_COEF);
    tsyn_high_zero = 1'b1;
    for (int j = 0; j < N_COEF; j++) begin
      if (j > int'(out_n_era) && out_gamma[j] != '0) gamma_deg_ok = 1'b0;
      if (j == int'(out_n_era) && out_gamma[j] == '0) gamma_deg_ok = 1'b0;
    end
    for (int j = 0; j < 2 * T_MAX; j++) begin
      if (CNT_W'(j) >= out_nk && out_tsyn[j] != '0) tsyn_high_zero = 1'b0;
    end
  end

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(in_ready))
  else $error("ers_era: in.ready is X");

  a_synd_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(synd_ready))
  else $error("ers_era: synd.ready is X");

  // Syndromes of a codeword whose last beat was accepted earlier, or in the same cycle.
  a_synd_order_after :
  assert property (@(posedge clk) disable iff (!armed) synd_fire && (int'(lead) > 0) |->
                   synd_ctx == eof_q[syn_wp])
  else $error("ers_era: syndromes out of codeword order");

  a_synd_order_same :
  assert property (@(posedge clk) disable iff (!armed)
                   synd_fire && in_eof_fire && (int'(lead) == 0) |-> synd_ctx == in_ctx)
  else $error("ers_era: syndromes out of codeword order");

  // Last beat of a codeword whose syndromes were accepted earlier.
  a_eof_order_after :
  assert property (@(posedge clk) disable iff (!armed) in_eof_fire && (int'(lead) < 0) |->
                   in_ctx == syn_q[eof_wp])
  else $error("ers_era: last beat out of the syndromes' codeword order");

  a_lead_range :
  assert property (@(posedge clk) disable iff (!armed) int'(lead) < ORD_DEPTH &&
                   int'(lead) > -ORD_DEPTH)
  else $error("ers_era: last beats and syndromes too far apart for the order check");

  a_out_order :
  assert property (@(posedge clk) disable iff (!armed) out_fire |->
                   out_cnt != '0 && out_ctx == syn_q[out_rp])
  else $error("ers_era: result out of codeword order");

  a_claim_range :
  assert property (@(posedge clk) disable iff (!armed) claim <= CLM_W'(NRB))
  else $error("ers_era: root buffer claims exceed its size");

  a_avail_range :
  assert property (@(posedge clk) disable iff (!armed) avail <= AV_W'(NRB))
  else $error("ers_era: root buffer holds more written entries than its size");

  a_read_written :
  assert property (@(posedge clk) disable iff (!armed) AV_W'(rb_rd_n) <= avail)
  else $error("ers_era: root buffer read past the written entries");

  a_mq_count_range :
  assert property (@(posedge clk) disable iff (!armed) mq_count <= QC_W'(Q_DEPTH))
  else $error("ers_era: summary queue count over its depth");

  a_bq_count_range :
  assert property (@(posedge clk) disable iff (!armed) bq_count <= QC_W'(Q_DEPTH))
  else $error("ers_era: build queue count over its depth");

  a_mq_push_room :
  assert property (@(posedge clk) disable iff (!armed) mq_push |-> mq_wr_ready)
  else $error("ers_era: summary queue pushed when full");

  a_bq_push_room :
  assert property (@(posedge clk) disable iff (!armed) bq_push |-> bq_wr_ready)
  else $error("ers_era: build queue pushed when full");

  a_mq_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) mq_pop |-> mq_valid)
  else $error("ers_era: summary queue popped when empty");

  a_bq_pop_valid :
  assert property (@(posedge clk) disable iff (!armed) bq_pop |-> bq_valid)
  else $error("ers_era: build queue popped when empty");

  a_bq_has_roots :
  assert property (@(posedge clk) disable iff (!armed) bq_valid |-> bq_n_root != '0 &&
                   bq_n_root <= CNT_W'(2 * T_MAX))
  else $error("ers_era: build queue entry without stored positions or with too many");

  a_cons_range :
  assert property (@(posedge clk) disable iff (!armed) bq_valid |-> rd_cons <= bq_n_root)
  else $error("ers_era: locator build read past the codeword's stored positions");

  a_gh_load_free :
  assert property (@(posedge clk) disable iff (!armed) gh_load |-> !gh_valid || gh_release)
  else $error("ers_era: Gamma hold register overwritten");

  a_gh_release_full :
  assert property (@(posedge clk) disable iff (!armed) gh_release |-> gh_valid)
  else $error("ers_era: empty Gamma hold register released");

  a_ld_gamma :
  assert property (@(posedge clk) disable iff (!armed) mod_ld |-> gh_valid)
  else $error("ers_era: modified-syndrome engine started without Gamma");

  a_state_legal :
  assert property (@(posedge clk) disable iff (!armed) int'(mod_state) < N_STATES)
  else $error("ers_era: modified-syndrome engine in an illegal state");

  a_run_gamma :
  assert property (@(posedge clk) disable iff (!armed) int'(mod_state) == ST_RUN |-> gh_valid)
  else $error("ers_era: modified-syndrome engine runs without Gamma");

  a_run_count :
  assert property (@(posedge clk) disable iff (!armed) int'(mod_state) == ST_RUN |->
                   mod_cnt < mod_ngrp)
  else $error("ers_era: modified-syndrome engine past the codeword's groups");

  a_out_one_source :
  assert property (@(posedge clk) disable iff (!armed) $onehot0({mod_out, byp_sin, byp_syn}))
  else $error("ers_era: two sources load the output register");

  a_out_free :
  assert property (@(posedge clk) disable iff (!armed) (mod_out || byp_sin || byp_syn) |->
                   !out_valid || out_ready)
  else $error("ers_era: output register overwritten before it was read");

  a_out_held :
  assert property (@(posedge clk) disable iff (!armed) out_valid && !out_ready |=> out_valid)
  else $error("ers_era: output dropped before it was read");

  a_gamma0 :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> out_gamma[0] == sym_t'(1))
  else $error("ers_era: gamma[0] is not 1");

  a_overflow_exact :
  assert property (@(posedge clk) disable iff (!armed) out_valid |->
                   out_overflow == (out_n_era > out_nk))
  else $error("ers_era: overflow flag differs from the erasure count against n-k");

  a_gamma_degree :
  assert property (@(posedge clk) disable iff (!armed) out_valid && !out_overflow |-> gamma_deg_ok)
  else $error("ers_era: gamma degree differs from n_era");

  a_tsyn_high_zero :
  assert property (@(posedge clk) disable iff (!armed) out_valid && !out_overflow |->
                   tsyn_high_zero)
  else $error("ers_era: modified syndrome at or above n-k is not zero");
endmodule
