// ers_csee_coef: Chien start values and row registers of sigma, gamma and omega (value scan).
// Start values: coefficient j of the error locator sigma (0..T_MAX), the erasure locator gamma
// (0..2*T_MAX) and the evaluator omega (0..2*T_MAX-1) times the profile's start offset
// chien_off[j] = alpha^(-j(n+z-1)) (one variable multiply per coefficient), so that row 0
// evaluates position n+z-1; gamma's coefficients above n-k and omega's from n-k are cleared.
// chien_off[0] = 1 by definition, so coefficient 0 is taken unscaled. sigma's start values and
// its shadow copy are also outputs, for the row registers of the decision scan.
// Scan set (sig/gam/om): direct takes the start values as row 0 when the scan set is free, start
// copies the shadow set (row 0 of the next codeword, loaded by load while a scan is busy), step
// multiplies coefficient j by the constant alpha^(j*P), moving the evaluation point down by P
// positions (next row).
// Latency: one cycle from load to the shadow set, one from direct, start or step to the row
// registers. No handshake: the controller asserts at most one of direct, start and step, never
// load and start together, and loads the shadow set only while it is free.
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
    input  sym_t   [    T_MAX:0] load_sigma,
    input  sym_t   [  2*T_MAX:0] load_gamma,
    input  sym_t   [2*T_MAX-1:0] load_omega,
    input  sym_t   [  2*T_MAX:0] load_off,
    // scan set: start of a codeword from the shadow set, or one row step
    input  logic                 start,
    input  logic                 step,
    input  field_e               scan_fld,
    output sym_t   [    T_MAX:0] sig,
    output sym_t   [  2*T_MAX:0] gam,
    output sym_t   [2*T_MAX-1:0] om,
    // sigma's start values and shadow copy, for the decision scan
    output sym_t   [    T_MAX:0] start_sig,
    output sym_t   [    T_MAX:0] sh_sig
);
  localparam int N_SIG = T_MAX + 1;  // sigma coefficients 0..T_MAX
  localparam int N_GAM = 2 * T_MAX + 1;  // gamma coefficients 0..2*T_MAX
  localparam int N_OM = 2 * T_MAX;  // omega coefficients 0..2*T_MAX-1

  sym_t [N_GAM-1:0] sh_gam;
  sym_t [ N_OM-1:0] sh_om;
  sym_t [N_GAM-1:0] start_gam;
  sym_t [ N_OM-1:0] start_om;
  sym_t [N_SIG-1:0] step_sig;
  sym_t [N_GAM-1:0] step_gam;
  sym_t [ N_OM-1:0] step_om;

  // Start values: one variable multiplier per coefficient above 0; gamma and omega masked by the
  // code's n-k (sigma has no coefficient above T_MAX).
  always_comb begin : p_start_values
    start_sig[0] = load_sigma[0];
    start_gam[0] = load_gamma[0];
    start_om[0]  = load_omega[0];
    for (int j = 1; j < N_SIG; j++) begin
      start_sig[j] = gf_mul(load_sigma[j], load_off[j], load_fld);
    end
    for (int j = 1; j < N_GAM; j++) begin
      start_gam[j] = (CNT_W'(j) <= load_nk) ? gf_mul(load_gamma[j], load_off[j], load_fld) : '0;
    end
    for (int j = 1; j < N_OM; j++) begin
      start_om[j] = (CNT_W'(j) < load_nk) ? gf_mul(load_omega[j], load_off[j], load_fld) : '0;
    end
  end

  // Row step: constant multipliers alpha^(j*P) (coefficient 0 keeps its value).
  assign step_sig[0] = sig[0];
  assign step_gam[0] = gam[0];
  assign step_om[0]  = om[0];
  for (genvar j = 1; j < N_SIG; j++) begin : g_step_sig
    ers_csee_cmul #(
        .EXP(j * P)
    ) u_cmul (
        .fld(scan_fld),
        .a  (sig[j]),
        .y  (step_sig[j])
    );
  end
  for (genvar j = 1; j < N_GAM; j++) begin : g_step_gam
    ers_csee_cmul #(
        .EXP(j * P)
    ) u_cmul (
        .fld(scan_fld),
        .a  (gam[j]),
        .y  (step_gam[j])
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
      sh_sig <= start_sig;
      sh_gam <= start_gam;
      sh_om  <= start_om;
    end
    if (direct) begin
      sig <= start_sig;
      gam <= start_gam;
      om  <= start_om;
    end else if (start) begin
      sig <= sh_sig;
      gam <= sh_gam;
      om  <= sh_om;
    end else if (step) begin
      sig <= step_sig;
      gam <= step_gam;
      om  <= step_om;
    end
  end
endmodule
