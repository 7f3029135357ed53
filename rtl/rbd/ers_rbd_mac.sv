// ers_rbd_mac: value array of the rebuild unit, 2*T_MAX lanes of five variable multipliers.
// Per rebuilt codeword, lane j evaluates omega(X_j^-1) by Horner, four coefficients a cycle:
// acc = acc*X^-4 + w_(4r+3)*X^-3 + w_(4r+2)*X^-2 + w_(4r+1)*X^-1 + w_(4r) (X = X_j) for
// r = R-1..0, R = max(1, ceil(e/4)), omega(x) = sum_{m<e} Q_(n-k-e+m) x^m; then
// e_j = c_j * acc (multiplier C, result cycle). The coefficients are held in a shift register
// of 2*T_MAX+4 entries, loaded with Q shifted so that the top quad w_(4R-1)..w_(4R-4) is in
// entries 2*T_MAX+3..2*T_MAX (Q is zero at and above n-k, so w_e.. pad e to a multiple of
// four), and shifted by four entries a step.
// While the constants engine runs (cph) multipliers A, B and C take its operands instead.
// Timing: load in cycle c (ld, with load_ok); steps c+1..c+R; fin_v from c+R+1 with the values
// on val until fin_take. A new codeword may load in the cycle of the last step (II = R) unless
// a result waits; a waiting result (fin_v without fin_take) stalls the steps.
module ers_rbd_mac
  import ers_pkg::*;
  import ers_rbd_pkg::*;
#(
    parameter  int T_MAX = 16,
    localparam int NE    = 2 * T_MAX
) (
    input  logic                           clk,
    input  logic                           rst,
    input  field_e                         fld,
    // constants engine operands (cph) and products
    input  logic                           cph,
    input  sym_t    [   NE-1:0]            ca_a,
    input  sym_t    [   NE-1:0]            ca_b,
    input  sym_t    [   NE-1:0]            cb_a,
    input  sym_t    [   NE-1:0]            cb_b,
    input  sym_t    [   NE-1:0]            cc_a,
    input  sym_t    [   NE-1:0]            cc_b,
    output sym_t    [   NE-1:0]            pa,
    output sym_t    [   NE-1:0]            pb,
    output sym_t    [   NE-1:0]            pc,
    // job constants
    input  sym_t    [   NE-1:0]            xi,
    input  sym_t    [   NE-1:0]            xi2,
    input  sym_t    [   NE-1:0]            xi3,
    input  sym_t    [   NE-1:0]            xi4,
    input  sym_t    [   NE-1:0]            cj,
    // codeword load
    output logic                           load_ok,
    input  logic                           ld,
    input  logic    [   NE-1:0][SYM_W-1:0] ld_q,      // errata syndromes Q
    input  logic    [CNT_W-1:0]            ld_hsh,    // alignment shift of Q
    input  logic    [CNT_W-1:0]            ld_hcnt,   // Horner steps R
    input  cw_ctx_t                        ld_ctx,
    // result
    output logic                           fin_v,
    input  logic                           fin_take,
    output cw_ctx_t                        fin_ctx,
    output sym_t    [   NE-1:0]            val,
    output logic                           idle
);
  localparam int NH = NE + 4;  // coefficient shift register entries

  if (T_MAX < 1) begin : g_bad_t
    $fatal(1, "ers_rbd_mac: T_MAX must be at least 1");
  end

  logic [NH-1:0][SYM_W-1:0] hq;  // coefficients, top quad in NH-1..NH-4
  logic [NH-1:0][SYM_W-1:0] hq_ld;
  logic [CNT_W-1:0] h_cnt;  // steps left
  logic h_busy;
  logic h_first;
  logic h_go;
  logic h_step;
  logic h_last;
  cw_ctx_t h_ctx;
  sym_t [NE-1:0] acc;
  sym_t [NE-1:0] ma_a;
  sym_t [NE-1:0] ma_b;
  sym_t [NE-1:0] mb_a;
  sym_t [NE-1:0] mb_b;
  sym_t [NE-1:0] mc_a;
  sym_t [NE-1:0] mc_b;
  sym_t [NE-1:0] pd;
  sym_t [NE-1:0] pe;

  // Alignment of Q: entry m of the register takes Q_(m - hsh) (barrel shift by the bits of hsh).
  always_comb begin
    hq_ld = '0;
    for (int i = 0; i < NE; i++) hq_ld[i] = ld_q[i];
    for (int b = 0; b < CNT_W; b++) begin
      if (ld_hsh[b]) hq_ld = hq_ld << (SYM_W * (1 << b));
    end
  end

  // The multipliers: A = acc * X^-4, B = w_(4r+3) * X^-3, D = w_(4r+2) * X^-2,
  // E = w_(4r+1) * X^-1, C = acc * c_j. D and E are not shared with the constants engine.
  always_comb begin
    for (int j = 0; j < NE; j++) begin
      ma_a[j] = cph ? ca_a[j] : acc[j];
      ma_b[j] = cph ? ca_b[j] : xi4[j];
      mb_a[j] = cph ? cb_a[j] : hq[NH-1];
      mb_b[j] = cph ? cb_b[j] : xi3[j];
      mc_a[j] = cph ? cc_a[j] : acc[j];
      mc_b[j] = cph ? cc_b[j] : cj[j];
      pa[j]   = gf_mul(ma_a[j], ma_b[j], fld);
      pb[j]   = gf_mul(mb_a[j], mb_b[j], fld);
      pc[j]   = gf_mul(mc_a[j], mc_b[j], fld);
      pd[j]   = gf_mul(hq[NH-2], xi2[j], fld);
      pe[j]   = gf_mul(hq[NH-3], xi[j], fld);
    end
  end

  assign h_go    = !fin_v || fin_take;
  assign h_step  = h_busy && h_go;
  assign h_last  = h_step && (h_cnt == CNT_W'(1));
  assign load_ok = !fin_v && (!h_busy || (h_cnt == CNT_W'(1)));
  assign idle    = !h_busy && !fin_v;
  assign val     = pc;

  always_ff @(posedge clk) begin
    if (rst) begin
      h_busy <= 1'b0;
      fin_v  <= 1'b0;
    end else begin
      if (ld) h_busy <= 1'b1;
      else if (h_last) h_busy <= 1'b0;
      if (h_last) fin_v <= 1'b1;
      else if (fin_take) fin_v <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ld) begin
      hq      <= hq_ld;
      h_cnt   <= ld_hcnt;
      h_first <= 1'b1;
      h_ctx   <= ld_ctx;
    end else if (h_step) begin
      hq      <= hq << (4 * SYM_W);
      h_cnt   <= h_cnt - CNT_W'(1);
      h_first <= 1'b0;
    end
    if (h_last) fin_ctx <= h_ctx;
    for (int j = 0; j < NE; j++) begin
      if (h_step) acc[j] <= (h_first ? sym_t'(0) : pa[j]) ^ pb[j] ^ pd[j] ^ pe[j] ^ hq[NH-4];
    end
  end
endmodule
