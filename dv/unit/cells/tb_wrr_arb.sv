// tb_wrr_arb: unit harness of the ers_wrr_arb common cell with ers_chk_onehot.
module tb_wrr_arb #(
    parameter int N  = 8,
    parameter int WW = 8
) (
    input  logic            clk,
    input  logic            rst,
    // bench parameters
    output logic [     7:0] par_n,
    output logic [     7:0] par_ww,
    // arbiter
    input  logic [   N-1:0] req,
    input  logic [N*WW-1:0] weight,
    input  logic            accept,
    output logic [   N-1:0] grant
);
  assign par_n  = 8'(N);
  assign par_ww = 8'(WW);

  // The unit and the checkers are held in reset from time zero until the bench's first reset
  // (the random initial state before it is never checked); after that dut_rst follows rst.
  logic chk_off = 1'b1;
  logic dut_rst;
  always @(posedge clk) if (rst) chk_off <= 1'b0;
  assign dut_rst = rst | chk_off;

  ers_wrr_arb #(
      .N (N),
      .WW(WW)
  ) u_dut (
      .clk   (clk),
      .rst   (dut_rst),
      .req   (req),
      .weight(weight),
      .accept(accept),
      .grant (grant)
  );

  ers_chk_onehot #(
      .N   (N),
      .NAME("wrr_arb.grant")
  ) u_chk (
      .clk  (clk),
      .rst  (dut_rst),
      .req  (req),
      .grant(grant)
  );
endmodule
