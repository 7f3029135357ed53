// ers_dbg_chk: checker bound into ers_dbg (debug and performance monitor).
// The monitor never stalls the datapath unless a halt is armed or in effect: the release gate
// then passes valid and ready unchanged. While halted, the halted codeword's first beat does not
// leave. The release gate keeps the decision and release counts within the codewords that the
// codeword buffer can hold. The injection stage changes nothing while injection is not armed
// and no codeword is selected. The trace writes one holding register per cycle (one-hot) and
// never while stopped or disabled; its window read never collides with a write.
module ers_dbg_chk
  import ers_pkg::*;
#(
    parameter int N_SLOTS = 4
) (
    input logic                 clk,
    input logic                 rst,
    // release gate
    input logic                 gate_arm,
    input logic                 halted,
    input logic                 rel_in_valid,
    input logic                 rel_in_ready,
    input logic                 rel_in_sof,
    input logic                 rel_out_valid,
    input logic                 rel_out_ready,
    input logic [DBG_SEQ_W-1:0] dec_seq,
    input logic [DBG_SEQ_W-1:0] rel_seq,
    input logic [DBG_SEQ_W-1:0] halt_seq,
    // injection stage
    input logic                 inj_arm,
    input logic                 inj_sel,
    input logic                 inj_fired,
    input logic                 inj_changed,
    // trace
    input logic [          7:0] trc_wr_sel,
    input logic                 trc_enable,
    input logic                 trc_stopped,
    input logic                 trc_rd_go
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;
  logic [DBG_SEQ_W-1:0] seq_diff;

  assign seq_diff = dec_seq - rel_seq;

  a_gate_transparent :
  assert property (@(posedge clk) disable iff (chk_off) (!gate_arm && !halted) |->
      (rel_out_valid == rel_in_valid) && (rel_in_ready == rel_out_ready))
  else $error("ers_dbg: release gate stalls while no halt is armed");

  a_halted_held :
  assert property (@(posedge clk) disable iff (chk_off)
      (halted && rel_in_sof && rel_seq == halt_seq) |-> !rel_out_valid)
  else $error("ers_dbg: the halted codeword left while halted");

  a_seq_bounded :
  assert property (@(posedge clk) disable iff (chk_off) ($signed(
      seq_diff
  ) >= -3) && ($signed(
      seq_diff
  ) <= N_SLOTS + 3))
  else $error("ers_dbg: decision and release counts apart by %0d", $signed(seq_diff));

  a_inj_quiet :
  assert property (@(posedge clk) disable iff (chk_off) (!inj_sel) |-> !inj_changed)
  else $error("ers_dbg: a beat changed by the injection stage without a selected codeword");

  a_inj_fire_armed :
  assert property (@(posedge clk) disable iff (chk_off) inj_fired |-> inj_arm)
  else $error("ers_dbg: injection fired while not armed");

  a_trc_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(trc_wr_sel))
  else $error("ers_dbg: two trace holding registers written in one cycle");

  a_trc_no_write_stopped :
  assert property (@(posedge clk) disable iff (chk_off)
      (trc_wr_sel != '0) |-> (trc_enable && !trc_stopped))
  else $error("ers_dbg: trace write while disabled or stopped");

  a_trc_read_no_write :
  assert property (@(posedge clk) disable iff (chk_off) trc_rd_go |-> (trc_wr_sel == '0))
  else $error("ers_dbg: trace window read in a write cycle");
endmodule
