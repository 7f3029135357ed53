// ers_syn_chk: properties of the syndrome computer, bound into every ers_syn instance.
// Input framing: a codeword starts with sof, ends with eof after exactly the profile's beat
// count, keeps its context, and its profile has 2 <= n-k <= 2*T_MAX. Stage 1: in.ready known,
// low whenever stage 1 holds a last beat for the result register, and no beat accepted behind
// a held one. Result register: never loaded while it holds an unread codeword, held until
// read, out.valid equal to its occupancy, codewords leave in the order of their last beats,
// syndromes at and above n-k of the codeword's profile are zero.
module ers_syn_chk
  import ers_pkg::*;
#(
    parameter  int T_MAX      = 16,
    parameter  int N_PROFILES = 8,
    localparam int PIDX_W     = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1
) (
    input logic                                 clk,
    input logic                                 rst,
    // decode stream
    input logic                                 in_valid,
    input logic                                 in_ready,
    input logic                                 in_sof,
    input logic                                 in_eof,
    input cw_ctx_t                              in_ctx,
    // stage 1 and result register
    input logic                                 s1_hold,
    input logic                                 res_load,
    input logic                                 res_valid,
    // syndrome output
    input logic                                 out_valid,
    input logic                                 out_ready,
    input logic    [   2*T_MAX-1:0][ SYM_W-1:0] out_synd,
    input cw_ctx_t                              out_ctx,
    // profile table
    input logic    [N_PROFILES-1:0][ CNT_W-1:0] prof_nk,
    input logic    [N_PROFILES-1:0][BEAT_W-1:0] prof_beats
);
  localparam int ORD_DEPTH = 4;  // codewords between the last beat and the output: at most 2
  localparam int ORD_AW = $clog2(ORD_DEPTH);

  logic                 in_fire;
  logic                 out_fire;
  logic                 in_cw;  // inside a codeword: sof seen, eof not yet
  cw_ctx_t              cw_ctx;
  logic    [BEAT_W-1:0] beat_idx;  // beat index of the next accepted beat
  logic    [BEAT_W-1:0] in_beats;  // beats of the codeword at the input
  logic    [ CNT_W-1:0] in_nk;
  logic    [PIDX_W-1:0] in_pidx;
  logic    [PIDX_W-1:0] out_pidx;
  logic                 high_zero;
  cw_ctx_t              ord_q                                              [ORD_DEPTH];
  logic    [ORD_AW-1:0] ord_wp;
  logic    [ORD_AW-1:0] ord_rp;
  logic    [  ORD_AW:0] ord_cnt;

  // Checks run once a reset has been applied and released: before it the state is arbitrary.
  logic                 rst_seen;
  logic                 armed;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign armed    = rst_seen && !rst;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign in_pidx  = (N_PROFILES > 1) ? in_ctx.prof[PIDX_W-1:0] : '0;
  assign out_pidx = (N_PROFILES > 1) ? out_ctx.prof[PIDX_W-1:0] : '0;
  assign in_beats = prof_beats[in_pidx];
  assign in_nk    = prof_nk[in_pidx];

  always_ff @(posedge clk) begin
    if (rst) begin
      in_cw    <= 1'b0;
      beat_idx <= '0;
    end else if (in_fire) begin
      in_cw    <= !in_eof;
      beat_idx <= in_eof ? '0 : beat_idx + BEAT_W'(1);
      if (in_fire) cw_ctx <= in_ctx;
    end
  end

  // Order reference: contexts of accepted last beats, in order.
  always_ff @(posedge clk) begin
    if (rst) begin
      ord_wp  <= '0;
      ord_rp  <= '0;
      ord_cnt <= '0;
    end else begin
      if (in_fire && in_eof) begin
        ord_q[ord_wp] <= in_ctx;
        ord_wp        <= ord_wp + ORD_AW'(1);
      end
      if (out_fire) ord_rp <= ord_rp + ORD_AW'(1);
      ord_cnt <= ord_cnt + (ORD_AW + 1)'(in_fire && in_eof) - (ORD_AW + 1)'(out_fire);
    end
  end

  always_comb begin
    high_zero = 1'b1;
    for (int j = 0; j < 2 * T_MAX; j++) begin
      if (CNT_W'(j) >= prof_nk[out_pidx] && out_synd[j] != '0) high_zero = 1'b0;
    end
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(in_ready))
  else $error("ers_syn: in.ready is X");

  a_sof_first :
  assert property (@(posedge clk) disable iff (!armed) in_fire && !in_cw |-> in_sof)
  else $error("ers_syn: codeword does not start with sof");

  a_sof_once :
  assert property (@(posedge clk) disable iff (!armed) in_fire && in_cw |-> !in_sof)
  else $error("ers_syn: sof inside a codeword");

  a_ctx_stable :
  // discard and last_cw may rise inside a codeword of a failed job (never fall); the
  // consumer takes them from the eof beat.
  assert property (@(posedge clk) disable iff (!armed)
      in_fire && in_cw |-> in_ctx.slot == cw_ctx.slot && in_ctx.cw_idx == cw_ctx.cw_idx &&
      in_ctx.prof == cw_ctx.prof && (in_ctx.discard || !cw_ctx.discard) &&
      (in_ctx.last_cw || !cw_ctx.last_cw))
  else $error("ers_syn: context changed inside a codeword");

  a_beat_range :
  assert property (@(posedge clk) disable iff (!armed) in_fire |-> beat_idx < in_beats)
  else $error("ers_syn: more beats than the profile's beat count");

  a_eof_at_count :
  assert property (@(posedge clk) disable iff (!armed) in_fire |->
                   in_eof == (beat_idx == in_beats - BEAT_W'(1)))
  else $error("ers_syn: last beat not at the profile's beat count");

  a_nk_range :
  assert property (@(posedge clk) disable iff (!armed) in_fire |->
                   in_nk >= CNT_W'(2) && in_nk <= CNT_W'(2 * T_MAX))
  else $error("ers_syn: n-k of the codeword's profile outside 2..2*T_MAX");

  a_hold_not_ready :
  assert property (@(posedge clk) disable iff (!armed) s1_hold |-> !in_ready)
  else $error("ers_syn: in.ready high while stage 1 holds a last beat");

  a_no_accept_behind_hold :
  assert property (@(posedge clk) disable iff (!armed) in_fire |-> !s1_hold)
  else $error("ers_syn: beat accepted behind a held last beat");

  a_res_no_overwrite :
  assert property (@(posedge clk) disable iff (!armed) res_load |-> !res_valid || out_ready)
  else $error("ers_syn: result register overwritten before it was read");

  a_res_held :
  assert property (@(posedge clk) disable iff (!armed) res_valid && !out_ready |=> res_valid)
  else $error("ers_syn: result register dropped before it was read");

  a_out_is_res :
  assert property (@(posedge clk) disable iff (!armed) out_valid == res_valid)
  else $error("ers_syn: out.valid differs from the result register occupancy");

  a_order_range :
  assert property (@(posedge clk) disable iff (!armed) ord_cnt <= (ORD_AW + 1)'(2))
  else $error("ers_syn: more than two codewords between the last beat and the output");

  a_out_order :
  assert property (@(posedge clk) disable iff (!armed) out_fire |->
                   ord_cnt != '0 && out_ctx == ord_q[ord_rp])
  else $error("ers_syn: syndromes out of codeword order");

  a_high_zero :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> high_zero)
  else $error("ers_syn: syndrome at or above n-k is not zero");
endmodule
