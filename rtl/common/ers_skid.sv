// ers_skid: two-entry skid buffer that registers valid, data and ready.
// Latency: one cycle from input to output. Neither side depends combinationally on the other:
// in_ready is a register (high while the skid entry is free), out_valid and out_data are
// registers. Full throughput: one beat per cycle when out_ready stays high.
module ers_skid #(
    parameter int W = 8
) (
    input  logic         clk,
    input  logic         rst,
    // input side
    input  logic         in_valid,
    output logic         in_ready,
    input  logic [W-1:0] in_data,
    // output side
    output logic         out_valid,
    input  logic         out_ready,
    output logic [W-1:0] out_data
);
  logic         skid_valid;
  logic [W-1:0] skid_data;
  logic         in_fire;
  logic         out_free;

  assign in_fire  = in_valid && in_ready;
  assign out_free = !out_valid || out_ready;

  // Control: the skid entry fills when a beat arrives while the output register is held.
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b1;
    end else begin
      if (out_free) begin
        out_valid  <= skid_valid || in_fire;
        skid_valid <= 1'b0;
        in_ready   <= 1'b1;
      end else if (in_fire) begin
        skid_valid <= 1'b1;
        in_ready   <= 1'b0;
      end
    end
  end

  // Data registers, enabled by the moves above.
  always_ff @(posedge clk) begin
    if (out_free) begin
      if (skid_valid) out_data <= skid_data;
      else if (in_fire) out_data <= in_data;
    end
    if (in_fire && !out_free) skid_data <= in_data;
  end
endmodule
