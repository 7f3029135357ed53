// tb_fifo: unit harness of the ers_fifo common cell with ers_chk_fifo and ers_chk_vr on both
// sides. par_* report the parameters to the bench.
module tb_fifo #(
    parameter  int W     = 8,
    parameter  int DEPTH = 4,
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst,
    // bench parameters
    output logic [   7:0] par_w,
    output logic [   7:0] par_depth,
    // write side
    input  logic          wr_valid,
    output logic          wr_ready,
    input  logic [ W-1:0] wr_data,
    // read side
    output logic          rd_valid,
    input  logic          rd_ready,
    output logic [ W-1:0] rd_data,
    // fill level
    output logic [CW-1:0] count
);
  assign par_w     = 8'(W);
  assign par_depth = 8'(DEPTH);

  // The unit and the checkers are held in reset from time zero until the bench's first reset
  // (the random initial state before it is never checked); after that dut_rst follows rst.
  logic chk_off = 1'b1;
  logic dut_rst;
  always @(posedge clk) if (rst) chk_off <= 1'b0;
  assign dut_rst = rst | chk_off;

  ers_fifo #(
      .W    (W),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst     (dut_rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
  );

  ers_chk_fifo #(
      .DEPTH(DEPTH),
      .CW   (CW)
  ) u_chk_fifo (
      .clk     (clk),
      .rst     (dut_rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .count   (count)
  );
  ers_chk_vr #(
      .W   (W),
      .NAME("fifo.wr")
  ) u_chk_wr (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload(wr_data)
  );
  ers_chk_vr #(
      .W   (W),
      .NAME("fifo.rd")
  ) u_chk_rd (
      .clk    (clk),
      .rst    (dut_rst),
      .valid  (rd_valid),
      .ready  (rd_ready),
      .payload(rd_data)
  );
endmodule
