// ers_enc_chk: encoder control properties. The coefficient engine is never restarted while
// busy, no message beat is encoded while the matrix is being computed, and a message beat and
// a parity beat never take the output stage in the same cycle (in_emit: a taken beat that loads
// the output stage; with the parity in the last message beat, a first beat with no output lanes
// is taken beside a parity beat).
module ers_enc_chk (
    input logic clk,
    input logic rst,
    input logic coef_start,
    input logic coef_busy,
    input logic in_fire,
    input logic in_emit,
    input logic par_fire
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_no_restart :
  assert property (@(posedge clk) disable iff (chk_off) coef_start |-> !coef_busy)
  else $error("ers_enc: coefficient engine restarted while busy");

  a_no_encode_while_loading :
  assert property (@(posedge clk) disable iff (chk_off) coef_busy |-> !in_fire)
  else $error("ers_enc: message beat taken while the matrix is computed");

  a_one_output :
  assert property (@(posedge clk) disable iff (chk_off) !(in_emit && par_fire))
  else $error("ers_enc: message and parity beat in one cycle");
endmodule
