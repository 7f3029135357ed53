// ers_era_bld: erasure locator build of the erasure unit at two roots per cycle, starting with
// the first captured root of a codeword. It builds the reversed locator
// Gamma_rev(x) = x^e Gamma(1/x) = prod (x + X_j) (coefficient m of Gamma_rev is Gamma_(e-m)),
// the form the modified-syndrome stage reads lowest index first.
//   Reader: takes two positions per cycle from the root buffer. While the codeword's capture is
//      running (no summary yet) it takes full groups only; once the summary gives the stored
//      count it takes the rest and marks the last group, or issues an end-only group if none
//      is left. Codewords without stored positions never reach this module.
//   T1: the group's locators. T2: pair terms s1 = Xa + Xb, s2 = Xa*Xb (the one multiplier).
//   Build: G <- G*(x^2 + s1 x + s2), two variable multipliers per coefficient in parallel and
//      a three-input XOR; a group marked first starts from G = 1; an end-only group leaves G.
//      A single last locator (odd count, Xb = 0) multiplies by x(x + Xa): G = x Gamma_rev.
// A finished G goes to the hold register as Gamma_rev (shifted down by one for an odd count)
// in the cycle of its last group if the hold register is free or freed in that cycle;
// otherwise it waits in the build register and the build stalls.
// Latency: a group read in cycle c is in G at the end of c+2; a codeword's Gamma_rev is in the
// hold register in the cycle after its last group is built.
// Handshakes: the summary queue head is popped with the codeword's last group; gh_valid/
// gh_release pass the hold register (released by the modified-syndrome stage with its result).
module ers_era_bld
  import ers_pkg::*;
  import ers_era_pkg::*;
#(
    parameter  int P       = 16,
    parameter  int T_MAX   = 16,
    parameter  int RB_ROWS = 5,
    parameter  int R       = 2,
    localparam int LANE_W  = $clog2(P),
    localparam int ROW_W   = (RB_ROWS > 1) ? $clog2(RB_ROWS) : 1,
    localparam int RB_AW   = LANE_W + ROW_W,
    localparam int PC_W    = $clog2(P + 1),
    localparam int RD_W    = $clog2(R + 1)
) (
    input  logic                              clk,
    input  logic                              rst,
    // root buffer
    input  logic     [   PC_W-1:0]            rb_wr_n,    // positions written this cycle
    input  field_e                            rb_wr_fld,  // field of the capturing codeword
    output logic     [  RB_AW-1:0]            rb_ra0,
    output logic     [  RB_AW-1:0]            rb_ra1,
    input  sym_t                              rb_rd0,
    input  sym_t                              rb_rd1,
    output logic     [   RD_W-1:0]            rb_rd_n,    // positions read this cycle
    // codeword summaries (codewords with stored positions)
    input  logic                              bq_valid,
    output logic                              bq_pop,
    input  era_bld_t                          bq_data,
    // hold register: coefficients 0..2*T_MAX-1 of Gamma_rev (zero above e, one at e)
    output logic                              gh_valid,
    output logic     [2*T_MAX-1:0][SYM_W-1:0] gh,
    input  logic                              gh_release
);
  localparam int NRB = RB_ROWS * P;
  localparam int N_COEF = 2 * T_MAX;
  localparam int AV_W = $clog2(NRB + 1);

  if (R != 2) begin : g_bad_r
    $fatal(1, "ers_era_bld: R (roots per cycle) must be 2");
  end

  // ---------------------------------------------------------------- reader
  logic [RB_AW-1:0]            rp;  // next entry to read
  logic [      R:0][RB_AW-1:0] rp_inc;
  logic [ AV_W-1:0]            avail;  // written entries not yet read
  logic [ AV_W-1:0]            avail_wr;  // the same with this cycle's writes
  logic [      R:0][ AV_W-1:0] avail_dec;  // avail_wr less 0..R entries read
  logic [CNT_W-1:0]            cons;  // positions of the current codeword already read
  logic [CNT_W-1:0]            rem;  // positions of the current codeword left (summary known)
  logic                        known;
  logic [ RD_W-1:0]            take;
  logic                        grp_last;
  logic                        issue;
  logic                        t1_free;

  assign known = bq_valid;
  assign rem   = bq_data.n_root - cons;

  // Group size: R positions while enough are there; the remainder once the count is known.
  always_comb begin
    if (known) begin
      take     = (rem >= CNT_W'(R)) ? RD_W'(R) : RD_W'(rem);
      grp_last = (rem <= CNT_W'(R));
    end else begin
      take     = (avail >= AV_W'(R)) ? RD_W'(R) : '0;
      grp_last = 1'b0;
    end
  end

  assign issue   = t1_free && (known || take != '0);
  assign rb_rd_n = issue ? take : '0;
  assign bq_pop  = issue && known && grp_last;

  function automatic logic [RB_AW-1:0] ptr_add(input logic [RB_AW-1:0] ptr,
                                               input logic [RD_W-1:0] n);
    logic [RB_AW:0] sum;
    sum = {1'b0, ptr} + (RB_AW + 1)'(n);
    return (sum >= (RB_AW + 1)'(NRB)) ? RB_AW'(sum - (RB_AW + 1)'(NRB)) : sum[RB_AW-1:0];
  endfunction

  // The read issue and the group size come late (stall chain, queue head): the counts are
  // formed for every group size before them.
  assign avail_wr = avail + AV_W'(rb_wr_n);
  always_comb begin
    for (int r = 0; r <= R; r++) avail_dec[r] = avail_wr - AV_W'(r);
  end

  // Read pointer candidates rp+0..R, wrapped at NRB, selected by the group size.
  always_comb begin
    rp_inc[0] = rp;
    for (int r = 1; r <= R; r++) rp_inc[r] = ptr_add(rp, RD_W'(r));
  end

  assign rb_ra0 = rp;
  assign rb_ra1 = rp_inc[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      rp    <= '0;
      avail <= '0;
      cons  <= '0;
    end else begin
      if (issue) rp <= rp_inc[take];
      avail <= issue ? avail_dec[take] : avail_wr;
      if (issue) cons <= grp_last ? '0 : cons + CNT_W'(take);
    end
  end

  // ---------------------------------------------------------------- T1, T2 pipeline
  logic   t1_valid;
  logic   t1_first;
  logic   t1_last;
  logic   t1_empty;  // end-only group: no locator
  logic   t1_single;  // one locator
  field_e t1_fld;
  sym_t   t1_xa;
  sym_t   t1_xb;
  logic   t2_valid;
  logic   t2_first;
  logic   t2_last;
  logic   t2_empty;
  logic   t2_single;
  field_e t2_fld;
  sym_t   t2_s1;
  sym_t   t2_s2;
  logic   t2_load;
  logic   bld_go;

  assign t2_load = t1_valid && (!t2_valid || bld_go);
  assign t1_free = !t1_valid || t2_load;

  always_ff @(posedge clk) begin
    if (issue) begin
      t1_first <= (cons == '0);
      t1_last  <= grp_last;
      t1_empty <= (take == '0);
      t1_single <= (int'(take) == 1);
      t1_fld   <= known ? bq_data.fld : rb_wr_fld;
      t1_xa    <= (take != '0) ? rb_rd0 : '0;
      t1_xb    <= (int'(take) == 2) ? rb_rd1 : '0;
    end
    if (t2_load) begin
      t2_first <= t1_first;
      t2_last  <= t1_last;
      t2_empty <= t1_empty;
      t2_single <= t1_single;
      t2_fld   <= t1_fld;
      t2_s1    <= t1_xa ^ t1_xb;
      t2_s2    <= gf_mul(t1_xa, t1_xb, t1_fld);
    end
  end

  // ---------------------------------------------------------------- build and hold registers
  logic [  N_COEF:0][SYM_W-1:0] gw;  // G being built, coefficients 0..2*T_MAX
  logic [  N_COEF:0][SYM_W-1:0] gw_nxt;
  logic                         gw_odd;  // gw holds x Gamma_rev (odd count)
  logic [N_COEF-1:0][SYM_W-1:0] gw_rev;  // Gamma_rev from gw
  logic [N_COEF-1:0][SYM_W-1:0] gw_nxt_rev;  // Gamma_rev from gw_nxt (last group)
  logic                         gw_final;  // gw holds a finished G waiting for gh
  logic                         gh_free;
  logic                         gh_xfer;  // gw -> gh
  logic                         gh_direct;  // finished G straight into gh

  // Coefficient m of G*(x^2 + s1 x + s2): g_(m-2) + s1 g_(m-1) + s2 g_m; the first group starts
  // from G = 1 (x^2 + s1 x + s2 itself); an end-only group keeps G.
  always_comb begin
    for (int m = 0; m <= N_COEF; m++) begin
      if (t2_first) begin
        gw_nxt[m] = (m == 0) ? t2_s2 : ((m == 1) ? t2_s1 : ((m == 2) ? sym_t'(1) : '0));
      end else if (t2_empty) begin
        gw_nxt[m] = gw[m];
      end else begin
        gw_nxt[m] = gf_mul(t2_s2, gw[m], t2_fld);
        if (m >= 1) gw_nxt[m] = gw_nxt[m] ^ gf_mul(t2_s1, gw[m-1], t2_fld);
        if (m >= 2) gw_nxt[m] = gw_nxt[m] ^ gw[m-2];
      end
    end
  end

  // Gamma_rev: G itself for an even count, G / x for an odd one (coefficient 0 of G is zero).
  always_comb begin
    for (int m = 0; m < N_COEF; m++) begin
      gw_rev[m]     = gw_odd ? gw[m+1] : gw[m];
      gw_nxt_rev[m] = t2_single ? gw_nxt[m+1] : gw_nxt[m];
    end
  end

  assign gh_free   = !gh_valid || gh_release;
  assign bld_go    = t2_valid && (!gw_final || gh_free);
  assign gh_xfer   = gw_final && gh_free;
  assign gh_direct = !gw_final && bld_go && t2_last && gh_free;

  always_ff @(posedge clk) begin
    if (bld_go) begin
      gw     <= gw_nxt;
      gw_odd <= t2_single;
    end
    if (gh_xfer) gh <= gw_rev;
    else if (gh_direct) gh <= gw_nxt_rev;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      gw_final <= 1'b0;
      gh_valid <= 1'b0;
    end else begin
      t1_valid <= issue || (t1_valid && !t2_load);
      t2_valid <= t2_load || (t2_valid && !bld_go);
      gw_final <= (bld_go && t2_last && !gh_direct) || (gw_final && !gh_xfer);
      gh_valid <= gh_xfer || gh_direct || (gh_valid && !gh_release);
    end
  end
endmodule
