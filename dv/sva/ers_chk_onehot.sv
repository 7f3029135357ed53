// ers_chk_onehot: a select or grant vector is one-hot or zero, and a grant only goes to a
// requester that asks. Bound into the arbiters.
module ers_chk_onehot #(
    parameter int N = 4,
    parameter string NAME = "grant"
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic [N-1:0] grant
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_onehot0 :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(grant))
  else $error("%s: more than one bit set", NAME);

  a_grant_req :
  assert property (@(posedge clk) disable iff (chk_off) (grant & ~req) == '0)
  else $error("%s: grant without request", NAME);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (chk_off) (req != '0) |-> (grant != '0))
  else $error("%s: requests pending and no grant", NAME);
endmodule
