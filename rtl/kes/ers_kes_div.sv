// ers_kes_div: recovers the plain syndromes S = T / Gamma mod x^(n-k) from the modified
// syndromes, for the evaluator of an erasure codeword.
// Systolic long division, one quotient symbol per cycle: the remainder array holds
// rem(j) = x^-j (T - Gamma * (S_0 + ... + S_(j-1) x^(j-1))), so rem_0(j) = S_j and
//   rem_i(j+1) = rem_(i+1)(j) + S_j * Gamma_(i+1)
// (one variable multiplier and one XOR per cell). S_0 = T_0 is stored at load; S_j is
// stored at step j. The result store has two combinational read ports.
// Timing: load in the codeword's handshake cycle, then n_steps steps in the next n_steps
// cycles; S_j is readable from the cycle after step j (S_0 from the cycle after load).
// Cells past index j of step j only hold the part of the remainder at degree n-k or above,
// which the solver does not use; the top cell is filled with zero.
module ers_kes_div #(
    parameter int T_MAX = 16
) (
    input  logic                                                     clk,
    input  logic                                                     rst,
    // codeword load (gamma_1..gamma_(2t-1); gamma_0 = 1 and gamma_2t take no part in S)
    input  logic                                                     load,
    input  ers_pkg::field_e                                          load_fld,
    input  logic            [       2*T_MAX-1:0][ers_pkg::SYM_W-1:0] load_tsyn,
    input  logic            [       2*T_MAX-1:1][ers_pkg::SYM_W-1:0] load_gamma,
    input  logic            [ers_pkg::CNT_W-1:0]                     load_steps,
    // plain syndrome read ports
    input  logic            [ers_pkg::CNT_W-1:0]                     rd_a_idx,
    output logic            [ers_pkg::SYM_W-1:0]                     rd_a_data,
    input  logic            [ers_pkg::CNT_W-1:0]                     rd_b_idx,
    output logic            [ers_pkg::SYM_W-1:0]                     rd_b_data
);
  import ers_pkg::*;

  localparam int NS = 2 * T_MAX;

  field_e fld;
  logic [CNT_W-1:0] steps_left;
  logic [CNT_W-1:0] wr_idx;
  logic step;
  logic [NS-1:0][SYM_W-1:0] rem;
  logic [NS-1:0][SYM_W-1:0] rem_next;
  logic [NS-1:1][SYM_W-1:0] gam;
  logic [NS-1:0][SYM_W-1:0] synd;

  assign step = (steps_left != '0);

  // ---------------------------------------------------------------- control
  always_ff @(posedge clk) begin
    if (rst) begin
      steps_left <= '0;
      wr_idx <= '0;
    end else if (load) begin
      steps_left <= load_steps;
      wr_idx <= CNT_W'(1);
    end else if (step) begin
      steps_left <= steps_left - CNT_W'(1);
      wr_idx <= wr_idx + CNT_W'(1);
    end
  end

  // ---------------------------------------------------------------- division step
  always_comb begin
    for (int i = 0; i < NS - 1; i++) begin
      rem_next[i] = rem[i+1] ^ gf_mul(rem[0], gam[i+1], fld);
    end
    rem_next[NS-1] = '0;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      fld <= load_fld;
      rem <= load_tsyn;
      for (int i = 1; i < NS; i++) gam[i] <= load_gamma[i];
    end else if (step) begin
      rem <= rem_next;
    end
  end

  // ---------------------------------------------------------------- result store
  always_ff @(posedge clk) begin
    if (load) synd[0] <= load_tsyn[0];
    for (int j = 1; j < NS; j++) begin
      if (step && wr_idx == CNT_W'(j)) synd[j] <= rem_next[0];
    end
  end

  // Reads past the last syndrome return zero.
  always_comb begin
    rd_a_data = '0;
    rd_b_data = '0;
    for (int j = 0; j < NS; j++) begin
      if (rd_a_idx == CNT_W'(j)) rd_a_data = synd[j];
      if (rd_b_idx == CNT_W'(j)) rd_b_data = synd[j];
    end
  end
endmodule
