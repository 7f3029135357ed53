// ers_qm_mul: pipelined unsigned product of an A_W-bit count and a B_W-bit byte size.
// Stage 1 forms the two partial products of the count's low and high halves (each
// A_W/2 x B_W); stage 2 adds them. Latency two cycles from en1 (operands taken) to the product,
// which is loaded by en2 and held until the next en2. Datapath only: no reset.
module ers_qm_mul #(
    parameter int A_W = 16,
    parameter int B_W = 11
) (
    input  logic               clk,
    // stage 1: operands
    input  logic               en1,
    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    // stage 2: product
    input  logic               en2,
    output logic [A_W+B_W-1:0] p
);
  localparam int H_W = A_W / 2;

  if (A_W < 2 || (A_W % 2) != 0 || B_W < 1) begin : g_bad_param0
    $fatal(1, "ers_qm_mul: A_W must be even and at least 2, B_W at least 1");
  end

  logic [H_W+B_W-1:0] p_lo;
  logic [H_W+B_W-1:0] p_hi;

  always_ff @(posedge clk) begin
    if (en1) begin
      p_lo <= a[H_W-1:0] * b;
      p_hi <= a[A_W-1:H_W] * b;
    end
  end

  always_ff @(posedge clk) begin
    if (en2) p <= {{H_W{1'b0}}, p_lo} + {p_hi, {H_W{1'b0}}};
  end
endmodule
