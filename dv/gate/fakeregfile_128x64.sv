// fakeregfile_128x64: simulation view of the ASAP7 register-file macro of that name (one write
// and one read port, 128 words of 64 bits) for the gate-level tests, on the behavioural
// model of ers_ram_rf_macro (read latency one cycle). The project writes every bit of a word
// (all-ones write mask); another mask is reported as an error, as the model has no mask.
module fakeregfile_128x64 (
    // write port
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    // read port
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic unused_rclk;

  // The project clocks both ports from one clock; the model takes the write clock.
  assign unused_rclk = rclk;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && wmask_in !== '1) begin
      $error("fakeregfile_128x64: write mask %h is not all ones", wmask_in);
    end
  end

  ers_ram_rf_macro #(
      .MD(128),
      .MW(64)
  ) u_model (
      .clk    (wclk),
      .wr_en  (wen_in),
      .wr_addr(waddr_in),
      .wr_data(wdata_in),
      .rd_en  (ren_in),
      .rd_addr(raddr_in),
      .rd_data(rdata_out)
  );
endmodule
