// ers_chk_regbus: protocol of the core-domain register bus (ers_regbus_if). An ack only
// answers a pending request, lasts one cycle, and the request with its address and direction
// stays unchanged until the ack; the request falls in the cycle after the ack.
module ers_chk_regbus (
    input logic        clk,
    input logic        rst,
    input logic        req,
    input logic        ack,
    input logic [15:0] addr,
    input logic        we
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (chk_off) ack |-> req)
  else $error("ers_regbus_if: ack without request");

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (chk_off) ack |=> !ack)
  else $error("ers_regbus_if: ack longer than one cycle");

  a_req_held :
  assert property (@(posedge clk) disable iff (chk_off) req && !ack |=> req && $stable(
      addr
  ) && $stable(
      we
  ))
  else $error("ers_regbus_if: request changed before ack");

  a_req_drops :
  assert property (@(posedge clk) disable iff (chk_off) ack |=> !req)
  else $error("ers_regbus_if: request still high after ack");
endmodule
