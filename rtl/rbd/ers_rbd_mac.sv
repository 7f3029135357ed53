// ers_rbd_mac: value array of the rebuild unit, 2*T_MAX lanes of five variable multipliers.
// Per rebuild codeword every lane forms one dot product of a per-job coefficient row with the
// plain syndromes S, four terms a cycle: acc = acc + sum_a w(4r+a) * s(4r+a), r = 0..R-1.
//   value lane j (vmask, j < e): w = the job's row j (coefficients of Gamma(x)/(1+X_j x),
//     reversed), s(u) = S_u; then e_j = c_j * acc (multiplier C, result cycle);
//   check lane q (cmask, spare errata syndrome i = 2*T_MAX-1-q < n-k-e): w(u) = Gamma_(e-u)
//     (shared row gr), s(u) = S_(i+u): acc = Q_i; spare_nz when a check lane is not zero.
// The syndromes sit in a shift register of 2*T_MAX+3 entries, shifted down by four a step, so
// that value lanes read its entries 0..3 and check lane q its entries i..i+3 (fixed wiring);
// the coefficient quad of step r is selected by the step counter. Terms past the job's e
// (value lanes) or e+1 (check lanes) are masked to zero.
// While the constants engine runs (cph) the five multipliers take its operands instead.
// Timing: load in cycle c (ld, with load_ok); steps c+1..c+R; fin_v from c+R+1 with the values
// on val until fin_take. A new codeword may load in the cycle of the last step (II = R) unless
// a result waits (fin_v without fin_take), which stalls the steps; a result taken in the
// cycle frees the array for a load in that cycle.
module ers_rbd_mac
  import ers_pkg::*;
#(
    parameter  int T_MAX = 16,
    localparam int NE    = 2 * T_MAX,
    localparam int NQ    = (NE + 3) / 4,  // coefficient quads, steps at most
    localparam int RS_W  = (NQ > 1) ? $clog2(NQ) : 1
) (
    input  logic                           clk,
    input  logic                           rst,
    input  field_e                         fld,
    // constants engine operands (cph) and products
    input  logic                           cph,
    input  sym_t    [   NE-1:0][      3:0] cm_a,      // step multipliers 0..3
    input  sym_t    [   NE-1:0][      3:0] cm_b,
    input  sym_t    [   NE-1:0]            cc_a,      // multiplier C
    input  sym_t    [   NE-1:0]            cc_b,
    output sym_t    [   NE-1:0][      3:0] pm,
    output sym_t    [   NE-1:0]            pc,
    // job constants
    input  sym_t    [   NE-1:0][   NE-1:0] w,         // value lane coefficient rows
    input  sym_t    [   NE-1:0]            gr,        // check coefficients Gamma_(e-u)
    input  logic    [   NE-1:0]            vmask,     // value lanes
    input  logic    [   NE-1:0]            cmask,     // check lanes
    input  sym_t    [   NE-1:0]            cj,
    input  logic    [CNT_W-1:0]            e,
    // codeword load
    output logic                           load_ok,
    input  logic                           ld,
    input  logic    [   NE-1:0][SYM_W-1:0] ld_s,      // plain syndromes S
    input  logic    [CNT_W-1:0]            ld_hcnt,   // steps R, 1..NQ
    input  logic                           ld_elig,   // rebuilt if the checks pass
    input  cw_ctx_t                        ld_ctx,
    // result
    output logic                           fin_v,
    input  logic                           fin_take,
    output cw_ctx_t                        fin_ctx,
    output logic                           fin_elig,
    output logic                           spare_nz,
    output sym_t    [   NE-1:0]            val,
    output logic                           idle
);
  localparam int NS = NE + 3;  // syndrome shift register entries

  if (T_MAX < 1) begin : g_bad_t
    $fatal(1, "ers_rbd_mac: T_MAX must be at least 1");
  end

  logic    [   NS-1:0][SYM_W-1:0] sd;  // S shifted down by four a step
  logic    [   NS-1:0][SYM_W-1:0] sd_ld;
  logic    [CNT_W-1:0]            h_cnt;  // steps left
  logic    [ RS_W-1:0]            h_r;  // step index
  logic                           h_busy;
  logic                           h_first;
  logic                           h_go;
  logic                           h_step;
  logic                           h_last;
  logic                           h_elig;
  cw_ctx_t                        h_ctx;
  logic    [      3:0]            vm_u;  // term 4r+a of a value lane inside e
  logic    [      3:0]            cm_u;  // term 4r+a of a check lane inside e+1
  sym_t    [      3:0]            gq;  // check coefficients of the step
  sym_t    [   NE-1:0][      3:0] op_a;
  sym_t    [   NE-1:0][      3:0] op_b;
  sym_t    [   NE-1:0]            mc_a;
  sym_t    [   NE-1:0]            mc_b;
  sym_t    [   NE-1:0]            acc;
  logic    [   NE-1:0]            chk_nz;

  always_comb begin
    sd_ld = '0;
    for (int i = 0; i < NE; i++) sd_ld[i] = ld_s[i];
  end

  // Term masks and the shared check coefficients of step h_r (the counter is a register).
  always_comb begin
    for (int a = 0; a < 4; a++) begin
      vm_u[a] = (int'(h_r) * 4 + a < int'(e));
      cm_u[a] = (int'(h_r) * 4 + a <= int'(e));
      gq[a]   = '0;
      for (int r = 0; r < NQ; r++) begin
        if (int'(h_r) == r && 4 * r + a < NE) gq[a] = gr[4*r+a];
      end
    end
  end

  // Step operands: value lanes a coefficient of their own row and S_(4r+a); check lanes the
  // shared coefficient and S_(i+4r+a). Lanes that are neither compute on zero.
  always_comb begin
    for (int q = 0; q < NE; q++) begin
      for (int a = 0; a < 4; a++) begin
        sym_t wq;
        wq = '0;
        for (int r = 0; r < NQ; r++) begin
          if (int'(h_r) == r && 4 * r + a < NE) wq = w[q][4*r+a];
        end
        if (vmask[q]) begin
          op_a[q][a] = vm_u[a] ? wq : '0;
          op_b[q][a] = sd[a];
        end else if (cmask[q]) begin
          op_a[q][a] = cm_u[a] ? gq[a] : '0;
          op_b[q][a] = sd[NE-1-q+a];
        end else begin
          op_a[q][a] = '0;
          op_b[q][a] = '0;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NE; q++) begin
      for (int a = 0; a < 4; a++) begin
        pm[q][a] = gf_mul(cph ? cm_a[q][a] : op_a[q][a], cph ? cm_b[q][a] : op_b[q][a], fld);
      end
      mc_a[q]   = cph ? cc_a[q] : acc[q];
      mc_b[q]   = cph ? cc_b[q] : cj[q];
      pc[q]     = gf_mul(mc_a[q], mc_b[q], fld);
      chk_nz[q] = cmask[q] && (acc[q] != '0);
    end
  end

  assign h_go     = !fin_v || fin_take;
  assign h_step   = h_busy && h_go;
  assign h_last   = h_step && (h_cnt == CNT_W'(1));
  assign load_ok  = h_go && (!h_busy || (h_cnt == CNT_W'(1)));
  assign idle     = !h_busy && !fin_v;
  assign val      = pc;
  assign spare_nz = |chk_nz;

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
      sd      <= sd_ld;
      h_cnt   <= ld_hcnt;
      h_r     <= '0;
      h_first <= 1'b1;
      h_ctx   <= ld_ctx;
      h_elig  <= ld_elig;
    end else if (h_step) begin
      sd      <= sd >> (4 * SYM_W);
      h_cnt   <= h_cnt - CNT_W'(1);
      h_r     <= h_r + RS_W'(1);
      h_first <= 1'b0;
    end
    if (h_last) begin
      fin_ctx  <= h_ctx;
      fin_elig <= h_elig;
    end
    for (int q = 0; q < NE; q++) begin
      if (h_step) begin
        acc[q] <= (h_first ? sym_t'(0) : acc[q]) ^ pm[q][0] ^ pm[q][1] ^ pm[q][2] ^ pm[q][3];
      end
    end
  end
endmodule
