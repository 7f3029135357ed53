// ers_syn_chk: properties of the syndrome computer, bound into every ers_syn instance.
// Input framing (a codeword starts with sof, ends with eof, keeps its context); in.ready known
// and low whenever stage 1 holds a last beat for the result register; no beat accepted behind
// a held one; the result register is never loaded while it holds an unread codeword and holds
// it until read; syndromes at and above n-k of the codeword's profile are zero.
module ers_syn_chk
  import ers_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8,
    localparam int PIDX_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1
) (
    input logic                                    clk,
    input logic                                    rst,
    // decode stream
    input logic                                    in_valid,
    input logic                                    in_ready,
    input logic                                    in_sof,
    input logic                                    in_eof,
    input cw_ctx_t                                 in_ctx,
    // stage 1 and result register
    input logic                                    s1_hold,
    input logic                                    res_load,
    input logic                                    res_valid,
    // syndrome output
    input logic                                    out_valid,
    input logic                                    out_ready,
    input logic    [2*T_MAX-1:0][SYM_W-1:0]         out_synd,
    input logic    [PIDX_W-1:0]                     out_prof,
    // profile table
    input logic    [N_PROFILES-1:0][CNT_W-1:0]      prof_nk
);
  logic    in_fire;
  logic    in_cw;  // inside a codeword: sof seen, eof not yet
  cw_ctx_t cw_ctx;
  logic    high_zero;

  // Checks run once a reset has been applied and released: before it the state is arbitrary.
  logic rst_seen;
  logic armed;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign armed = rst_seen && !rst;

  assign in_fire = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_cw <= 1'b0;
    end else if (in_fire) begin
      in_cw <= !in_eof;
      if (in_sof) cw_ctx <= in_ctx;
    end
  end

  always_comb begin
    logic [PIDX_W-1:0] pidx;
    pidx      = (N_PROFILES > 1) ? out_prof : '0;
    high_zero = 1'b1;
    for (int j = 0; j < 2 * T_MAX; j++) begin
      if (CNT_W'(j) >= prof_nk[pidx] && out_synd[j] != '0) high_zero = 1'b0;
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
  assert property (@(posedge clk) disable iff (!armed) in_fire && in_cw |-> in_ctx == cw_ctx)
  else $error("ers_syn: context changed inside a codeword");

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

  a_high_zero :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> high_zero)
  else $error("ers_syn: syndrome at or above n-k is not zero");
endmodule
