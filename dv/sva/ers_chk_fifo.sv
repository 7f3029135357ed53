// ers_chk_fifo: checker bound into every ers_fifo instance.
// No write is offered into a full FIFO as accepted, no read out of an empty one, the count stays
// within DEPTH and moves by the accepted writes minus the accepted reads.
module ers_chk_fifo #(
    parameter int DEPTH = 4,
    parameter int CW = 3
) (
    input logic          clk,
    input logic          rst,
    input logic          wr_valid,
    input logic          wr_ready,
    input logic          rd_valid,
    input logic          rd_ready,
    input logic [CW-1:0] count
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_count_range :
  assert property (@(posedge clk) disable iff (chk_off) count <= CW'(DEPTH))
  else $error("ers_fifo: count over depth");

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (chk_off) (count == CW'(DEPTH)) |-> !wr_ready)
  else $error("ers_fifo: ready while full");

  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (chk_off) (count == '0) |-> !rd_valid)
  else $error("ers_fifo: valid while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (chk_off) ##1 !$past(
      rst
  ) |-> count == $past(
      count
  ) + CW'($past(
      wr_valid && wr_ready
  )) - CW'($past(
      rd_valid && rd_ready
  )))
  else $error("ers_fifo: count does not follow the accepted transfers");
endmodule
