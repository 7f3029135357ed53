// ers_credit: credit counter for a resource of MAX units (outstanding transfers, entries).
// count is the number of units held: take (one unit) raises it, give (one unit back) lowers it,
// both in one cycle leave it unchanged. avail (count < MAX) and count come from registers. The
// user takes only while avail is high and gives only while count is not zero (a give in the
// cycle of a take counts after the take); the bound checker asserts both.
// Latency: count and avail change in the cycle after take or give.
module ers_credit #(
    parameter int MAX = 8,  // units of the resource
    localparam int CW = $clog2(MAX + 1)
) (
    input  logic          clk,
    input  logic          rst,
    // one unit taken, one unit given back
    input  logic          take,
    input  logic          give,
    // state
    output logic          avail,
    output logic [CW-1:0] count
);
  if (MAX < 1) begin : g_bad_param0
    $fatal(1, "ers_credit: MAX must be at least 1");
  end

  logic [CW-1:0] count_q;
  logic          avail_q;
  logic [CW-1:0] count_nx;

  always_comb begin
    count_nx = count_q;
    if (take && !give) count_nx = count_q + CW'(1);
    else if (give && !take) count_nx = count_q - CW'(1);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      count_q <= '0;
      avail_q <= 1'b1;
    end else begin
      count_q <= count_nx;
      avail_q <= (count_nx < CW'(MAX));
    end
  end

  assign count = count_q;
  assign avail = avail_q;
endmodule
