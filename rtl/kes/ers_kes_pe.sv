// ers_kes_pe: one processing element of the RiBM systolic array (cell i of 0..3t).
// Holds delta_i and theta_i. One iteration:
//   delta_i <- gamma * delta_(i+1) + delta_0 * theta_i
//   theta_i <- delta_(i+1) when the iteration swaps (delta_0 != 0 and k >= 0), else theta_i
// gamma, delta_0 and swap are broadcast by the solver control; delta_(i+1) comes from the
// right-hand neighbour (zero beyond cell 3t). Critical path: one variable GF multiplier and
// one two-input XOR.
// While the solver is idle (first high, from its state register) the second multiplier takes
// the first-iteration operands f_delta0 * f_theta instead, and f_prod returns the product: the
// solver uses it to run the first iteration of an erasure-free codeword in its load cycle.
// load writes load_delta and load_theta; load has priority over iter. Datapath registers:
// enables, no reset.
// Latency: the updated values are visible in the cycle after iter or load.
module ers_kes_pe (
    input  logic                                 clk,
    // field of the codeword in the array, and of the input while idle
    input  ers_pkg::field_e                      fld,
    // initialization
    input  logic                                 load,
    input  logic            [ers_pkg::SYM_W-1:0] load_delta,
    input  logic            [ers_pkg::SYM_W-1:0] load_theta,
    // iteration controls broadcast to every cell
    input  logic                                 iter,
    input  logic                                 swap,
    input  logic            [ers_pkg::SYM_W-1:0] gamma,
    input  logic            [ers_pkg::SYM_W-1:0] delta0,
    // neighbour
    input  logic            [ers_pkg::SYM_W-1:0] delta_right,
    // first-iteration operands, used while first is high
    input  logic                                 first,
    input  logic            [ers_pkg::SYM_W-1:0] f_delta0,
    input  logic            [ers_pkg::SYM_W-1:0] f_theta,
    output logic            [ers_pkg::SYM_W-1:0] f_prod,
    // cell state, and the value the current iteration writes
    output logic            [ers_pkg::SYM_W-1:0] delta,
    output logic            [ers_pkg::SYM_W-1:0] delta_next
);
  import ers_pkg::*;

  sym_t theta;
  sym_t m_a;
  sym_t m_b;

  assign m_a = first ? f_delta0 : delta0;
  assign m_b = first ? f_theta : theta;
  assign f_prod = gf_mul(m_a, m_b, fld);
  assign delta_next = gf_mul(gamma, delta_right, fld) ^ f_prod;

  always_ff @(posedge clk) begin
    if (load) begin
      delta <= load_delta;
      theta <= load_theta;
    end else if (iter) begin
      delta <= delta_next;
      if (swap) theta <= delta_right;
    end
  end
endmodule
