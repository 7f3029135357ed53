// ers_chk_credit: checker bound into every ers_credit instance.
// The user's rules: a take only while avail is high, a give only while units are held or in
// the cycle of a take. The counter: count never exceeds MAX, avail is exactly count < MAX,
// count moves by take minus give from one cycle to the next, and a reset leaves count zero with
// avail high. The same properties are proved on the cell by the formal target.
module ers_chk_credit #(
    parameter  int MAX = 8,
    localparam int CW  = $clog2(MAX + 1)
) (
    input logic          clk,
    input logic          rst,
    input logic          take,
    input logic          give,
    input logic          avail,
    input logic [CW-1:0] count
);

  // The checks start once the synchronized reset has been seen asserted: before it every
  // register holds a random initial value.
  logic rst_seen;
  logic chk_off;
  initial rst_seen = 1'b0;
  always @(posedge clk) if (rst) rst_seen <= 1'b1;
  assign chk_off = rst || !rst_seen;

  a_take_avail :
  assert property (@(posedge clk) disable iff (chk_off) take |-> avail)
  else $error("ers_credit: take while no unit is available");

  a_give_held :
  assert property (@(posedge clk) disable iff (chk_off) give |-> (take || count != '0))
  else $error("ers_credit: give while no unit is held");

  a_count_max :
  assert property (@(posedge clk) disable iff (chk_off) count <= CW'(MAX))
  else $error("ers_credit: count over MAX");

  a_avail :
  assert property (@(posedge clk) disable iff (chk_off) avail == (count < CW'(MAX)))
  else $error("ers_credit: avail does not follow count");

  // The previous cycle's inputs and count. The step is compared one bit wider, so that a
  // step past MAX or below zero cannot wrap into a legal value.
  logic rst_q;
  logic take_q;
  logic give_q;
  logic [CW-1:0] count_q;
  logic step_ok;
  always @(posedge clk) begin
    rst_q   <= rst;
    take_q  <= take;
    give_q  <= give;
    count_q <= count;
  end
  assign step_ok = (CW + 1)'(count) == (CW + 1)'(count_q) + (CW + 1)'(take_q) - (CW + 1)'(give_q);

  a_count_step :
  assert property (@(posedge clk) disable iff (chk_off) !rst_q |-> step_ok)
  else $error("ers_credit: count does not follow take and give");

  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_seen) rst_q |-> (count == '0 && avail))
  else $error("ers_credit: not empty after reset");
endmodule
