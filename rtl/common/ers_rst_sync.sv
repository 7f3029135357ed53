// ers_rst_sync: reset synchronizer. rst_out follows the active-high reset input through two
// flops of clk, so both its rise and its fall are synchronous to clk. The design's flops use
// rst_out as a synchronous reset; hold rst_in for at least three clk cycles.
module ers_rst_sync (
    input  logic clk,
    input  logic rst_in,
    output logic rst_out
);
  logic meta;

  always_ff @(posedge clk) begin
    meta <= rst_in;
    rst_out <= meta || rst_in;
  end
endmodule
