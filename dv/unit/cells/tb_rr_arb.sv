// tb_rr_arb: unit harness of the ers_rr_arb common cell with ers_chk_onehot.
module tb_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst,
    // bench parameters
    output logic [  7:0] par_n,
    // arbiter
    input  logic [N-1:0] req,
    input  logic         accept,
    output logic [N-1:0] grant
);
  assign par_n = 8'(N);

  // The unit and the checkers are held in reset from time zero until the bench's first reset
  // (the random initial state before it is never checked); after that dut_rst follows rst.
  logic chk_off = 1'b1;
  logic dut_rst;
  always @(posedge clk) if (rst) chk_off <= 1'b0;
  assign dut_rst = rst | chk_off;

  ers_rr_arb #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst   (dut_rst),
      .req   (req),
      .accept(accept),
      .grant (grant)
  );

  ers_chk_onehot #(
      .N   (N),
      .NAME("rr_arb.grant")
  ) u_chk (
      .clk  (clk),
      .rst  (dut_rst),
      .req  (req),
      .grant(grant)
  );
endmodule
