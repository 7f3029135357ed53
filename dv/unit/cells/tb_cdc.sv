// tb_cdc: unit harness of the ers_cdc_handshake common cell; each domain has its own clock
// and reset. ers_chk_vr checks the bench's source-side handshake.
module tb_cdc #(
    parameter int W = 16
) (
    // bench parameters
    output logic [  7:0] par_w,
    // source domain
    input  logic         src_clk,
    input  logic         src_rst,
    input  logic         src_valid,
    output logic         src_ready,
    input  logic [W-1:0] src_data,
    // destination domain
    input  logic         dst_clk,
    input  logic         dst_rst,
    output logic         dst_valid,
    output logic [W-1:0] dst_data
);
  assign par_w = 8'(W);

  ers_cdc_handshake #(
      .W(W)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // The checker starts with the first source reset: the random initial state at time zero,
  // before reset is applied, is not checked.
  logic chk_off = 1'b1;
  always @(posedge src_clk) if (src_rst) chk_off <= 1'b0;

  ers_chk_vr #(
      .W   (W),
      .NAME("cdc.src")
  ) u_chk_src (
      .clk    (src_clk),
      .rst    (src_rst | chk_off),
      .valid  (src_valid),
      .ready  (src_ready),
      .payload(src_data)
  );
endmodule
