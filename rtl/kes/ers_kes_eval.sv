// ers_kes_eval: high-order evaluator of an erasure codeword from the final errata locator and
// the plain syndromes: omega[j] = coefficient (n-k)+j of lambda(x)*S(x).
// Horner over the syndromes in ascending order, s = S_m0 .. S_(n-k-1), one per step:
//   acc <- x^-1 (acc + s * lambda), terms below x^0 dropped
//   acc_i <- acc_(i+1) + s * lambda_(i+1)
// After the n-k-m0 steps acc = (x^-(n-k) lambda(x) S(x)) without its negative powers, which is
// omega exactly whenever m0 <= n-k - deg(lambda): the syndromes below m0 only reach negative
// powers. One variable multiplier and one XOR per coefficient.
// Timing: clear in one cycle, one step per cycle after it; acc_next is the value the current
// step writes, so the last step can be captured directly by the output register.
module ers_kes_eval #(
    parameter int T_MAX = 16
) (
    input  logic                                                     clk,
    // field of the codeword
    input  ers_pkg::field_e                                          fld,
    // control
    input  logic                                                     clear,
    input  logic                                                     step,
    // operands: syndrome of this step, locator coefficients lambda_1..lambda_2t
    input  logic            [ers_pkg::SYM_W-1:0]                     s,
    input  logic            [         2*T_MAX:1][ers_pkg::SYM_W-1:0] lambda,
    // value the current step writes into the accumulator
    output logic            [       2*T_MAX-1:0][ers_pkg::SYM_W-1:0] acc_next
);
  import ers_pkg::*;

  localparam int NS = 2 * T_MAX;

  logic [NS-1:0][SYM_W-1:0] acc;

  always_comb begin
    for (int i = 0; i < NS; i++) begin
      acc_next[i] = gf_mul(s, lambda[i+1], fld);
      if (i + 1 < NS) acc_next[i] = acc_next[i] ^ acc[i+1];
    end
  end

  always_ff @(posedge clk) begin
    if (clear) acc <= '0;
    else if (step) acc <= acc_next;
  end
endmodule
