// ers_csee_coef: Chien start values and row registers of the locator and evaluator coefficients.
// Start values: coefficient j of lambda and omega times the profile's start offset
// chien_off[j] = alpha^(-j(n+z-1)) (one variable multiply per coefficient), so that row 0
// evaluates position n+z-1; coefficients above n-k (lambda) or from n-k (omega) are cleared.
// chien_off[0] = 1 by definition, so coefficient 0 is taken unscaled.
// Scan set (lam/om): direct takes the start values as row 0 when the scan set is free, start
// copies the shadow set (row 0 of the next codeword, loaded by load while a codeword is being
// scanned), step multiplies coefficient j by the constant alpha^(j*P), moving the evaluation
// point down by P positions (next row).
// Latency: one cycle from load to the shadow set, one from direct, start or step to lam/om.
// No handshake: the controller asserts at most one of direct, start and step, never load and
// direct together, and loads the shadow set only while it is free.
module ers_csee_coef
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16
) (
    input  logic                 clk,
    // start values (result of the key-equation solver and the profile's start offsets)
    input  logic                 load,
    input  logic                 direct,
    input  field_e               load_fld,
    input  logic   [  CNT_W-1:0] load_nk,
    input  sym_t   [  2*T_MAX:0] load_lambda,
    input  sym_t   [2*T_MAX-1:0] load_omega,
    input  sym_t   [  2*T_MAX:0] load_off,
    // scan set: start of a codeword from the shadow set, or one row step
    input  logic                 start,
    input  logic                 step,
    input  field_e               scan_fld,
    output sym_t   [  2*T_MAX:0] lam,
    output sym_t   [2*T_MAX-1:0] om
);
  localparam int N_LAM = 2 * T_MAX + 1;  // lambda coefficients 0..2*T_MAX
  localparam int N_OM = 2 * T_MAX;  // omega coefficients 0..2*T_MAX-1

  sym_t [N_LAM-1:0] sh_lam;
  sym_t [ N_OM-1:0] sh_om;
  sym_t [N_LAM-1:0] start_lam;
  sym_t [ N_OM-1:0] start_om;
  sym_t [N_LAM-1:0] step_lam;
  sym_t [ N_OM-1:0] step_om;

  // Start values: one variable multiplier per coefficient above 0, masked by the code's n-k.
  always_comb begin : p_start_values
    start_lam[0] = load_lambda[0];
    start_om[0]  = load_omega[0];
    for (int j = 1; j < N_LAM; j++) begin
      start_lam[j] = (CNT_W'(j) <= load_nk) ? gf_mul(load_lambda[j], load_off[j], load_fld) : '0;
    end
    for (int j = 1; j < N_OM; j++) begin
      start_om[j] = (CNT_W'(j) < load_nk) ? gf_mul(load_omega[j], load_off[j], load_fld) : '0;
    end
  end

  // Row step: constant multipliers alpha^(j*P) (coefficient 0 keeps its value).
  assign step_lam[0] = lam[0];
  assign step_om[0]  = om[0];
  for (genvar j = 1; j < N_LAM; j++) begin : g_step_lam
    ers_csee_cmul #(
        .EXP(j * P)
    ) u_cmul (
        .fld(scan_fld),
        .a  (lam[j]),
        .y  (step_lam[j])
    );
  end
  for (genvar j = 1; j < N_OM; j++) begin : g_step_om
    ers_csee_cmul #(
        .EXP(j * P)
    ) u_cmul (
        .fld(scan_fld),
        .a  (om[j]),
        .y  (step_om[j])
    );
  end

  // Datapath registers, enabled by load, direct, start and step.
  always_ff @(posedge clk) begin
    if (load) begin
      sh_lam <= start_lam;
      sh_om  <= start_om;
    end
    if (direct) begin
      lam <= start_lam;
      om  <= start_om;
    end else if (start) begin
      lam <= sh_lam;
      om  <= sh_om;
    end else if (step) begin
      lam <= step_lam;
      om  <= step_om;
    end
  end
endmodule
