// ers_kes_pe: one processing element of the RiBM systolic array (cell i of 0..3t).
// Holds delta_i and theta_i. One iteration:
//   delta_i <- gamma * delta_(i+1) + delta_0 * theta_i
//   theta_i <- delta_(i+1) when the iteration swaps (delta_0 != 0 and k >= 0), else theta_i
// gamma, delta_0 and swap are broadcast by the solver control; delta_(i+1) comes from the
// right-hand neighbour (zero beyond cell 3t). Critical path: one variable GF multiplier and
// one two-input XOR.
// load writes the initial value into both registers (theta(0) = delta(0)); load has priority
// over iter. Datapath registers: enables, no reset.
// Latency: the updated values are visible in the cycle after iter.
module ers_kes_pe (
    input  logic                                 clk,
    // field of the codeword in the array
    input  ers_pkg::field_e                      fld,
    // initialization
    input  logic                                 load,
    input  logic            [ers_pkg::SYM_W-1:0] load_val,
    // iteration controls broadcast to every cell
    input  logic                                 iter,
    input  logic                                 swap,
    input  logic            [ers_pkg::SYM_W-1:0] gamma,
    input  logic            [ers_pkg::SYM_W-1:0] delta0,
    // neighbour
    input  logic            [ers_pkg::SYM_W-1:0] delta_right,
    // cell state, and the value the current iteration writes
    output logic            [ers_pkg::SYM_W-1:0] delta,
    output logic            [ers_pkg::SYM_W-1:0] delta_next
);
  import ers_pkg::*;

  sym_t theta;

  assign delta_next = gf_mul(gamma, delta_right, fld) ^ gf_mul(delta0, theta, fld);

  always_ff @(posedge clk) begin
    if (load) begin
      delta <= load_val;
      theta <= load_val;
    end else if (iter) begin
      delta <= delta_next;
      if (swap) theta <= delta_right;
    end
  end
endmodule
