// ers_chk_vr: protocol checker of one valid/ready interface, bound into the design.
// Checks, outside reset: valid and ready are never X; the payload is never X while valid; once
// valid is high it stays high, with the payload unchanged, until ready is seen.
module ers_chk_vr #(
    parameter int W = 1,
    parameter string NAME = "vr"
) (
    input logic         clk,
    input logic         rst,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_valid_known :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(valid))
  else $error("%s: valid is X", NAME);

  a_ready_known :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(ready))
  else $error("%s: ready is X", NAME);

  a_payload_known :
  assert property (@(posedge clk) disable iff (chk_off) valid |-> !$isunknown(payload))
  else $error("%s: payload is X while valid", NAME);

  a_valid_held :
  assert property (@(posedge clk) disable iff (chk_off) valid && !ready |=> valid)
  else $error("%s: valid dropped before ready", NAME);

  a_payload_held :
  assert property (@(posedge clk) disable iff (chk_off) valid && !ready |=> $stable(payload))
  else $error("%s: payload changed while stalled", NAME);
endmodule
