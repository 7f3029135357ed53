// ers_sync2: two-flop synchronizer for W independent level signals into the clk domain.
// Latency: two clk cycles. Only for levels or for signals that change once per handshake
// (toggles); a multi-bit value must be held stable by its source across the crossing.
module ers_sync2 #(
    parameter int W = 1
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [W-1:0] d,
    output logic [W-1:0] q
);
  logic [W-1:0] meta;

  always_ff @(posedge clk) begin
    if (rst) begin
      meta <= '0;
      q <= '0;
    end else begin
      meta <= d;
      q <= meta;
    end
  end
endmodule
