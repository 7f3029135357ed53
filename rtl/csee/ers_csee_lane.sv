// ers_csee_lane: one lane of the P-parallel Chien search and Forney evaluator (position
// X = alpha^i of lane LANE in the row being issued).
// Stage 1: lane sums of the even and odd halves of lambda and omega at X^-1, each term a
// coefficient times the constant alpha^(j*LANE) (constant multipliers and an XOR tree); the
// Forney factor F = X^(-(fcr+n-k)) of the row (forney0 on row 0, times forney_step per row).
// Stage 2: root flag lambda_even + lambda_odd = 0 (valid positions only), the inverse of
// lambda_odd from the ROM, and the numerator F * omega (one variable multiply).
// Stage 3 (combinational, written by the caller): error value numerator * 1/lambda_odd where
// the root flag is set, else 0 (one variable multiply).
// Latency: issue -> stage 1 registers -> stage 2 registers (s2_root) -> s3_val in the same cycle.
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
    input  sym_t   [  2*T_MAX:0] lam,
    input  sym_t   [2*T_MAX-1:0] om,
    input  sym_t                 forney0,
    input  sym_t                 forney_step,
    // stage 1 (row valid and field)
    input  logic                 s1_valid,
    input  field_e               s1_fld,
    // stage 2 (field) and results
    input  field_e               s2_fld,
    output logic                 s2_root,
    output sym_t                 s3_val
);
  localparam int N_LAM = 2 * T_MAX + 1;
  localparam int N_OM = 2 * T_MAX;

  if (LANE < 0 || LANE >= P) begin : g_bad_param0
    $fatal(1, "ers_csee_lane: LANE must be in 0..P-1");
  end

  sym_t [N_LAM-1:0] lam_term;
  sym_t [ N_OM-1:0] om_term;
  sym_t             lam_even;
  sym_t             lam_odd;
  sym_t             om_even;
  sym_t             om_odd;
  sym_t             forney_next;
  sym_t             inv_odd;
  // stage 1 registers
  sym_t             s1_lam_even;
  sym_t             s1_lam_odd;
  sym_t             s1_om_even;
  sym_t             s1_om_odd;
  sym_t             s1_forney;
  logic             s1_lane_vld;
  // stage 2 registers
  sym_t             s2_inv;
  sym_t             s2_num;

  // Stage 1 terms: coefficient j times alpha^(j*LANE).
  for (genvar j = 0; j < N_LAM; j++) begin : g_lam_term
    ers_csee_cmul #(
        .EXP(j * LANE)
    ) u_cmul (
        .fld(issue_fld),
        .a  (lam[j]),
        .y  (lam_term[j])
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

  // Stage 1 sums, split into even and odd halves (lambda_odd is X^-1 times the derivative).
  always_comb begin : p_half_sums
    lam_even = '0;
    lam_odd  = '0;
    om_even  = '0;
    om_odd   = '0;
    for (int j = 0; j < N_LAM; j += 2) lam_even = lam_even ^ lam_term[j];
    for (int j = 1; j < N_LAM; j += 2) lam_odd = lam_odd ^ lam_term[j];
    for (int j = 0; j < N_OM; j += 2) om_even = om_even ^ om_term[j];
    for (int j = 1; j < N_OM; j += 2) om_odd = om_odd ^ om_term[j];
  end

  // Forney factor of the issued row: loaded on row 0, one variable multiply per row after.
  assign forney_next = issue_first ? forney0 : gf_mul(s1_forney, forney_step, issue_fld);

  // Stage 1 registers.
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_lam_even <= lam_even;
      s1_lam_odd  <= lam_odd;
      s1_om_even  <= om_even;
      s1_om_odd   <= om_odd;
      s1_forney   <= forney_next;
      s1_lane_vld <= !issue_pad;
    end
  end

  // Stage 2: root flag, inverse ROM of lambda_odd, Forney numerator.
  ers_gf_inv_rom u_inv_rom (
      .fld (s1_fld),
      .addr(s1_lam_odd),
      .data(inv_odd)
  );

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_root <= s1_lane_vld && ((s1_lam_even ^ s1_lam_odd) == '0);
      s2_inv  <= inv_odd;
      s2_num  <= gf_mul(s1_forney, s1_om_even ^ s1_om_odd, s1_fld);
    end
  end

  // Stage 3: error value where a root was found.
  assign s3_val = s2_root ? gf_mul(s2_num, s2_inv, s2_fld) : '0;
endmodule
