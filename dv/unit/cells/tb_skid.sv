// tb_skid: unit harness of the ers_skid common cell with ers_chk_vr on both sides.
module tb_skid #(
    parameter int W = 8
) (
    input  logic         clk,
    input  logic         rst,
    // bench parameters
    output logic [  7:0] par_w,
    // input side
    input  logic         in_valid,
    output logic         in_ready,
    input  logic [W-1:0] in_data,
    // output side
    output logic         out_valid,
    input  logic         out_ready,
    output logic [W-1:0] out_data
);
  assign par_w = 8'(W);

  // The unit and the checkers are held in reset from time zero until the bench's first reset
  // (the random initial state before it is never checked); after that dut_rst follows rst.
  logic chk_off = 1'b1;
  logic dut_rst;
  always @(posedge clk) if (rst) chk_off <= 1'b0;
  assign dut_rst = rst | chk_off;

  ers_skid #(
      .W(W)
  ) u_dut (
      .clk      (clk),
      .rst      (dut_rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  ers_chk_vr #(
      .W   (W),
      .NAME("skid.in")
  ) u_chk_in (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload(in_data)
  );
  ers_chk_vr #(
      .W   (W),
      .NAME("skid.out")
  ) u_chk_out (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload(out_data)
  );
endmodule
