// ers_csee_lane: one lane of the P-parallel Chien search and Forney evaluator (position
// X = alpha^i of lane LANE in the row being issued).
// Stage 1: lane sums at X^-1 of the even and odd halves of sigma and gamma and of omega, each
// term a coefficient times the constant alpha^(j*LANE) (constant multipliers and an XOR tree);
// the Forney factor F = X^(-(fcr+n-k)) of the row (forney0 on row 0, times forney_step a row).
// Stage 2: error flag sigma = 0 and erasure flag gamma = 0 (valid positions only), the
// denominator psi_odd = sigma_odd*gamma + sigma*gamma_odd (two multiplies in parallel and an
// XOR), and the numerator F * omega where the position is an error or an erasure, else 0 (one
// multiply in parallel).
// Stage 3 (combinational, written by the caller): errata value numerator * 1/psi_odd, the
// inverse from the ROM (inverse ROM and one multiply in series).
// Latency: issue -> stage 1 registers -> stage 2 registers -> s3_val in the same cycle.
// No handshake: the stages never stall; the controller issues a row only when the output FIFO
// has room for it, and s1_valid marks a row in stage 1.
module ers_csee_lane
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int T_MAX = 16,
    parameter int LANE = 0
) (
    input  logic                 clk,
    // row issued from the scan registers
    input  logic                 issue,
    input  logic                 issue_first,
    input  logic                 issue_pad,
    input  field_e               issue_fld,
    input  sym_t   [    T_MAX:0] sig,
    input  sym_t   [  2*T_MAX:0] gam,
    input  sym_t   [2*T_MAX-1:0] om,
    input  sym_t                 forney0,
    input  sym_t                 forney_step,
    // stage 1 (row valid and field)
    input  logic                 s1_valid,
    input  field_e               s1_fld,
    // stage 2 (field) and results
    input  field_e               s2_fld,
    output sym_t                 s3_val
);
  localparam int N_SIG = T_MAX + 1;
  localparam int N_GAM = 2 * T_MAX + 1;
  localparam int N_OM = 2 * T_MAX;

  if (LANE < 0 || LANE >= P) begin : g_bad_param0
    $fatal(1, "ers_csee_lane: LANE must be in 0..P-1");
  end

  sym_t [N_SIG-1:0] sig_term;
  sym_t [N_GAM-1:0] gam_term;
  sym_t [ N_OM-1:0] om_term;
  sym_t             sig_even;
  sym_t             sig_odd;
  sym_t             gam_even;
  sym_t             gam_odd;
  sym_t             om_sum;
  sym_t             forney_next;
  // stage 1 registers
  sym_t             s1_sig_even;
  sym_t             s1_sig_odd;
  sym_t             s1_gam_even;
  sym_t             s1_gam_odd;
  sym_t             s1_om;
  sym_t             s1_forney;
  logic             s1_lane_vld;
  // stage 2 logic and registers
  sym_t             sig_val;
  sym_t             gam_val;
  logic             is_err;
  logic             is_era;
  sym_t             psi_odd;
  sym_t             num;
  sym_t             s2_psi_odd;
  sym_t             s2_num;
  sym_t             inv_psi;

  // Stage 1 terms: coefficient j times alpha^(j*LANE).
  for (genvar j = 0; j < N_SIG; j++) begin : g_sig_term
    ers_csee_cmul #(
        .EXP(j * LANE)
    ) u_cmul (
        .fld(issue_fld),
        .a  (sig[j]),
        .y  (sig_term[j])
    );
  end
  for (genvar j = 0; j < N_GAM; j++) begin : g_gam_term
    ers_csee_cmul #(
        .EXP(j * LANE)
    ) u_cmul (
        .fld(issue_fld),
        .a  (gam[j]),
        .y  (gam_term[j])
    );
  end
  for (genvar j = 0; j < N_OM; j++) begin : g_om_term
    ers_csee_cmul #(
        .EXP(j * LANE)
    ) u_cmul (
        .fld(issue_fld),
        .a  (om[j]),
        .y  (om_term[j])
    );
  end

  // Stage 1 sums: the locators split into even and odd halves (p_odd is X^-1 times the
  // derivative), omega whole (at most 2*T_MAX terms, the depth of a 17-term half for T_MAX = 16).
  always_comb begin : p_half_sums
    sig_even = '0;
    sig_odd  = '0;
    gam_even = '0;
    gam_odd  = '0;
    om_sum   = '0;
    for (int j = 0; j < N_SIG; j += 2) sig_even = sig_even ^ sig_term[j];
    for (int j = 1; j < N_SIG; j += 2) sig_odd = sig_odd ^ sig_term[j];
    for (int j = 0; j < N_GAM; j += 2) gam_even = gam_even ^ gam_term[j];
    for (int j = 1; j < N_GAM; j += 2) gam_odd = gam_odd ^ gam_term[j];
    for (int j = 0; j < N_OM; j++) om_sum = om_sum ^ om_term[j];
  end

  // Forney factor of the issued row: loaded on row 0, one variable multiply per row after.
  assign forney_next = issue_first ? forney0 : gf_mul(s1_forney, forney_step, issue_fld);

  // Stage 1 registers.
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_sig_even <= sig_even;
      s1_sig_odd  <= sig_odd;
      s1_gam_even <= gam_even;
      s1_gam_odd  <= gam_odd;
      s1_om       <= om_sum;
      s1_forney   <= forney_next;
      s1_lane_vld <= !issue_pad;
    end
  end

  // Stage 2: flags, psi_odd = (sigma*gamma)_odd = sigma_odd*gamma + sigma*gamma_odd exactly, and
  // the numerator. The flag gating of the numerator runs beside its multiply, so stage 3 holds
  // only the inverse ROM and the final multiply.
  always_comb begin : p_stage2
    sig_val = s1_sig_even ^ s1_sig_odd;
    gam_val = s1_gam_even ^ s1_gam_odd;
    is_err  = s1_lane_vld && (sig_val == '0);
    is_era  = s1_lane_vld && (gam_val == '0);
    psi_odd = gf_mul(s1_sig_odd, gam_val, s1_fld) ^ gf_mul(sig_val, s1_gam_odd, s1_fld);
    num     = (is_err || is_era) ? gf_mul(s1_forney, s1_om, s1_fld) : '0;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_psi_odd <= psi_odd;
      s2_num     <= num;
    end
  end

  // Stage 3: errata value (0 where the numerator was cleared; the inverse of 0 reads 0, so a
  // double root of psi, an error at an erasure, gives 0).
  ers_gf_inv_rom u_inv_rom (
      .fld (s2_fld),
      .addr(s2_psi_odd),
      .data(inv_psi)
  );

  assign s3_val = gf_mul(s2_num, inv_psi, s2_fld);
endmodule
