// ers_regs_chk: checker bound into ers_regs_axil (AXI4-Lite side of the register block).
// Checks, outside the register-domain reset: an access being sent or waiting for its answer
// is answered within RSP_LIMIT reg cycles, whatever the core domain does (no hang through a
// core-domain reset); while the core-domain reset is seen, no access leaves towards the core
// and an access in flight is answered SLVERR in the next cycle; a response from the core is
// only taken while an access waits for it.
module ers_regs_chk #(
    parameter int RSP_LIMIT = 256  // reg cycles from the address handshake to the answer
) (
    input logic       clk,
    input logic       rst,
    input logic [1:0] state,      // ST_IDLE, ST_SEND, ST_WAIT, ST_RESP of ers_regs_axil
    input logic       core_down,  // core-domain reset seen in reg_clk
    input logic       req_send,   // request handed to the crossing
    input logic       rsp_valid,  // response out of the crossing
    input logic       rsp_err     // registered error of the answer
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;
  localparam logic [1:0] ST_SEND = 2'd1;
  localparam logic [1:0] ST_WAIT = 2'd2;
  localparam logic [1:0] ST_RESP = 2'd3;
  localparam int CNT_W = $clog2(RSP_LIMIT + 1);

  logic [CNT_W-1:0] wait_cnt;

  always_ff @(posedge clk) begin
    if (rst || !(state == ST_SEND || state == ST_WAIT)) wait_cnt <= '0;
    else if (wait_cnt != CNT_W'(RSP_LIMIT)) wait_cnt <= wait_cnt + CNT_W'(1);
  end

  a_no_hang :
  assert property (@(posedge clk) disable iff (chk_off) wait_cnt < CNT_W'(RSP_LIMIT))
  else $error("ers_regs: register access unanswered for %0d reg cycles", RSP_LIMIT);

  a_no_send_in_reset :
  assert property (@(posedge clk) disable iff (chk_off) core_down |-> !req_send)
  else $error("ers_regs: request sent to the core domain during its reset");

  a_abort_slverr :
  assert property (@(posedge clk) disable iff (chk_off)
      core_down && (state == ST_SEND || state == ST_WAIT) |=> state == ST_RESP && rsp_err)
  else $error("ers_regs: access in flight at a core reset not answered SLVERR");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (chk_off) rsp_valid |-> state == ST_WAIT)
  else $error("ers_regs: response from the core domain with no access waiting");
endmodule
