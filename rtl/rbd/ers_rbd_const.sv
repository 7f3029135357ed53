// ers_rbd_const: reconstruction-constants engine of the rebuild unit, once per rebuild job.
// Adds the punctured positions 0..p-1, takes the job's position list (plist), converts every
// position to X_j and X_j^-1 (ers_rbd_pos) into lane j, and then, with the value array's five
// multipliers per lane (shared):
//   chain  D_j = prod_{k != j} (1 + X_k X_j^-1) and Gamma(x) = prod_k (1 + X_k x), two factors a
//          cycle (a pair X_a, X_b broadcast as X_a + X_b and X_a X_b);
//   Fermat D_j^-1 = D_j^(2^m-2), m-1 steps; alongside, the power (X_j^-1)^(fcr+e-1) and the
//          division g_j = Gamma/(1+X_j x) from both ends, ceil(e/2) steps, into the rows
//          w_j(u) = g_(j,e-1-u) and gr(u) = Gamma_(e-u);
//   final  c_j = power * D_j^-1 (e_j = c_j * sum_u w_j(u) S_u);
//   rows   the distinct rows of the positions, ascending (alongside), and each one's rank.
// The list is bad (jobfail, CPL_BAD_LIST) with an entry out of range, more than n-k positions,
// or a repeated position (D_j = 0), pulsed once the chain is done (e = 0: at the lanes' end).
// Constants stay until release (the job's last codeword has passed the value array); only then
// is the next job's list taken (plist.ready).
// Latency: the first transfer is taken 1+ceil(p/NL) cycles after it is offered. From the last
// transfer in cycle c: lanes written by c+5; jobfail at c+ceil(e/2)+10; constants ready at
// c+ceil(e/2)+9+max(m, ceil(e/2), L+1), L the bit length of fcr+e-1 (at most 11); e = 0: c+7.
module ers_rbd_const
  import ers_pkg::*;
  import ers_rbd_pkg::*;
#(
    parameter  int P          = 16,
    parameter  int T_MAX      = 16,
    parameter  int N_PROFILES = 8,
    parameter  int NL         = 8,
    localparam int NE         = 2 * T_MAX,
    localparam int LANE_W     = $clog2(P),
    localparam int NROWS      = 1024 / P,
    localparam int ROW_W      = $clog2(NROWS),
    localparam int RK_W       = (NE > 1) ? $clog2(NE) : 1,
    localparam int NR_W       = $clog2(NE + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst,
    // profile table
           ers_prof_if.user                           prof,
    // position lists
           ers_plist_if.dst                           plist,
    // bad list report
           ers_jobfail_if.src                         jobfail,
    // shared multipliers of the value array (used while cst_busy)
    output sym_t              [   NE-1:0][       3:0] m_a,            // step multipliers
    output sym_t              [   NE-1:0][       3:0] m_b,
    output sym_t              [   NE-1:0]             mc_a,           // multiplier C
    output sym_t              [   NE-1:0]             mc_b,
    input  sym_t              [   NE-1:0][       3:0] m_p,
    input  sym_t              [   NE-1:0]             mc_p,
    // job constants, stable while cst_ready
    output logic                                      cst_busy,
    output logic                                      cst_ready,
    input  logic                                      cst_release,
    output logic              [JOB_W-1:0]             cst_slot,
    output logic                                      cst_bad,
    output field_e                                    cst_fld,
    output logic              [CNT_W-1:0]             cst_e,
    output logic                                      cst_unchecked,
    output logic              [CNT_W-1:0]             cst_hcnt,       // array steps R, >= 1
    output logic              [   NE-1:0]             cst_lmask,      // lanes holding a position
    output logic              [   NE-1:0]             cst_cmask,      // spare check lanes
    output sym_t              [   NE-1:0][    NE-1:0] cst_w,          // coefficient rows
    output sym_t              [   NE-1:0]             cst_gr,         // Gamma_(e-u)
    output sym_t              [   NE-1:0]             cst_c,
    output logic              [   NE-1:0][  RK_W-1:0] cst_rank,
    output logic              [   NE-1:0][LANE_W-1:0] cst_lane,
    output logic              [   NE-1:0][ ROW_W-1:0] cst_rl,         // rows in ascending order
    output logic              [ NR_W-1:0]             cst_nrows,
    output logic              [CNT_W-1:0]             cst_ii          // max(hcnt, nrows)
);
  localparam int PRE_W = $clog2(NL + 1);
  localparam int E_W = 7;  // entry count, up to 63 listed plus 63 punctured
  localparam int PW_W = N_W + 1;  // exponent fcr+e-1
  localparam int FC_W = 4;  // Fermat step count
  localparam int PIDX_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;

  if (NL < 1) begin : g_bad_nl
    $fatal(1, "ers_rbd_const: NL must be at least 1");
  end
  if (P < 2 || (1 << LANE_W) != P || P > 512) begin : g_bad_p
    $fatal(1, "ers_rbd_const: P must be a power of two in 2..512");
  end
  if (T_MAX < 1 || NE > (1 << CNT_W) - 4) begin : g_bad_t
    $fatal(1, "ers_rbd_const: T_MAX must lie in 1..%0d", ((1 << CNT_W) - 4) / 2);
  end

  typedef enum logic [2:0] {
    C_IDLE  = 3'd0,  // waiting for a job's first list transfer
    C_LIST  = 3'd1,  // taking the list
    C_PUNCT = 3'd2,  // adding the punctured positions (before the list)
    C_DRAIN = 3'd3,  // last conversions in flight
    C_CHAIN = 3'd4,  // D_j product chain (power and row list alongside)
    C_FERM  = 3'd5,  // D_j^-1
    C_FIN   = 3'd6,  // c_j once the power and the row list are done
    C_READY = 3'd7   // constants held for the job's codewords
  } cst_state_e;

  cst_state_e st;
  cst_state_e st_nx;

  // ---------------------------------------------------------------- job parameters
  logic pl_fire;
  logic first_fire;  // a job's first list transfer offered: its parameters are latched
  logic [PIDX_W-1:0] pl_pidx;
  prof_cfg_t pl_cfg;
  logic [JOB_W-1:0] jb_slot;
  field_e jb_fld;
  logic [N_W-1:0] jb_n;
  logic [CNT_W-1:0] jb_p;
  logic [N_W-1:0] jb_nz1;
  logic [CNT_W-1:0] jb_nk;
  logic [N_W-1:0] jb_fcr;

  // The punctured positions go first (lanes 0..p-1), before the list is taken, so that only
  // the converter latency lies between the last list transfer and the product chain.
  assign plist.ready = (st == C_LIST);
  assign pl_fire     = plist.valid && plist.ready;
  assign first_fire  = plist.valid && (st == C_IDLE);
  assign pl_pidx     = (N_PROFILES > 1) ? plist.prof[PIDX_W-1:0] : '0;
  // Profile index bits above the table's size are zero (the queue manager checks the index).
  logic unused_pl_prof;
  assign unused_pl_prof = ^plist.prof;
  assign pl_cfg         = prof.cfg[pl_pidx];

  always_ff @(posedge clk) begin
    if (first_fire) begin
      jb_slot <= plist.slot;
      jb_fld  <= pl_cfg.field;
      jb_n    <= pl_cfg.n;
      jb_p    <= pl_cfg.punct;
      jb_nz1  <= N_W'(pl_cfg.n + N_W'(prof.pad[pl_pidx]) - N_W'(1));
      jb_nk   <= prof.nk[pl_pidx];
      jb_fcr  <= pl_cfg.fcr;
    end
  end

  // ---------------------------------------------------------------- punctured positions
  logic [CNT_W-1:0] pc;  // next punctured position to add
  logic punct_last;
  logic [NL-1:0][LIST_W-1:0] pu_pos;
  logic [NL-1:0] pu_en;

  assign punct_last = (int'(pc) + NL >= int'(jb_p));
  always_comb begin
    for (int q = 0; q < NL; q++) begin
      pu_pos[q] = LIST_W'(pc) + LIST_W'(q);
      pu_en[q]  = (int'(pc) + q < int'(jb_p));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pc <= '0;
    end else if (first_fire) begin
      pc <= '0;
    end else if (st == C_PUNCT) begin
      pc <= CNT_W'(int'(pc) + NL);
    end
  end

  // ---------------------------------------------------------------- conversion
  logic cv_in_v;
  logic [NL-1:0][LIST_W-1:0] cv_in_pos;
  logic [NL-1:0] cv_in_en;
  field_e cv_in_fld;
  logic cv_v;
  logic [NL-1:0] cv_en;
  logic [NL-1:0] cv_inr;
  sym_t [NL-1:0] cv_x;
  sym_t [NL-1:0] cv_xi;
  logic [NL-1:0][N_W-1:0] cv_off;
  logic [NL-1:0][PRE_W-1:0] cv_pre;
  logic [PRE_W-1:0] cv_cnt;
  logic cv_busy;

  assign cv_in_v   = pl_fire || (st == C_PUNCT);
  assign cv_in_pos = (st == C_PUNCT) ? pu_pos : plist.pos;
  assign cv_in_en  = (st == C_PUNCT) ? pu_en : (plist.en & {NL{pl_fire}});
  assign cv_in_fld = jb_fld;

  ers_rbd_pos #(
      .NL(NL)
  ) u_pos (
      .clk     (clk),
      .rst     (rst),
      .in_v    (cv_in_v),
      .in_pos  (cv_in_pos),
      .in_en   (cv_in_en),
      .in_punct(st == C_PUNCT),
      .in_fld  (cv_in_fld),
      .job_n   (jb_n),
      .job_p   (jb_p),
      .job_nz1 (jb_nz1),
      .out_v   (cv_v),
      .out_en  (cv_en),
      .out_inr (cv_inr),
      .out_x   (cv_x),
      .out_xi  (cv_xi),
      .out_off (cv_off),
      .out_pre (cv_pre),
      .out_cnt (cv_cnt),
      .busy    (cv_busy)
  );

  // ---------------------------------------------------------------- lane write (compaction)
  logic [E_W-1:0] cnt;  // positions written so far, saturating
  logic [NE-1:0] wr;
  sym_t [NE-1:0] wr_x;
  sym_t [NE-1:0] wr_xi;
  logic [NE-1:0][N_W-1:0] wr_off;
  logic [NROWS-1:0] rmask;  // rows that hold a position
  logic bad_rng;  // an entry out of range
  logic [E_W-1:0] ec;  // positions held in lanes

  always_comb begin
    for (int j = 0; j < NE; j++) begin
      wr[j]     = 1'b0;
      wr_x[j]   = '0;
      wr_xi[j]  = '0;
      wr_off[j] = '0;
      for (int q = 0; q < NL; q++) begin
        if (cv_v && cv_en[q] && (cnt + E_W'(cv_pre[q]) == E_W'(j))) begin
          wr[j]     = 1'b1;
          wr_x[j]   = wr_x[j] | cv_x[q];
          wr_xi[j]  = wr_xi[j] | cv_xi[q];
          wr_off[j] = wr_off[j] | cv_off[q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt     <= '0;
      rmask   <= '0;
      bad_rng <= 1'b0;
    end else if (first_fire) begin
      cnt     <= '0;
      rmask   <= '0;
      bad_rng <= 1'b0;
    end else if (cv_v) begin
      cnt <= (int'(cnt) + int'(cv_cnt) > (1 << E_W) - 1) ? '1 : cnt + E_W'(cv_cnt);
      for (int q = 0; q < NL; q++) begin
        if (cv_en[q] && cv_inr[q]) rmask[cv_off[q][N_W-1:LANE_W]] <= 1'b1;
        if (cv_en[q] && !cv_inr[q]) bad_rng <= 1'b1;
      end
    end
  end

  assign ec = (int'(cnt) > NE) ? E_W'(NE) : cnt;

  // ---------------------------------------------------------------- lane registers
  sym_t [NE-1:0] xr;  // X_j
  sym_t [NE-1:0] xi;  // X_j^-1
  logic [NE-1:0][ROW_W-1:0] row;
  logic [NE-1:0][LANE_W-1:0] lane;
  logic [NE-1:0][RK_W-1:0] rank;
  sym_t [NE-1:0] dd;  // D_j, then its inverse
  sym_t [NE-1:0] fm;  // chain factor, then the Fermat square
  sym_t [NE-1:0] pw;  // power accumulator
  sym_t [NE-1:0] pb;  // power base
  sym_t [NE-1:0] cc;  // c_j
  sym_t [NE-1:0] gl;  // Gamma_(q+1) in lane q (Gamma_0 = 1)
  sym_t [NE-1:0] gbu;  // upward division: g_(j,s)
  sym_t [NE-1:0] gtd;  // downward division: g_(j,e-1-s)
  sym_t [NE-1:0][NE-1:0] wr_c;  // coefficient rows w_j(u) = g_(j,e-1-u)
  sym_t [NE-1:0] gr;  // Gamma_(e-u)
  logic [NE-1:0] lmask;
  logic [NE-1:0] cmask;

  for (genvar j = 0; j < NE; j++) begin : g_lmask
    assign lmask[j] = (E_W'(j) < ec);
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NE; j++) begin
      if (wr[j]) begin
        xr[j]   <= wr_x[j];
        xi[j]   <= wr_xi[j];
        row[j]  <= wr_off[j][N_W-1:LANE_W];
        lane[j] <= wr_off[j][LANE_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- chain, power, Fermat, final
  logic chain_go;  // DRAIN -> CHAIN: all lanes written
  logic [E_W-1:0] ct;  // first factor index of the next pair to broadcast
  // Broadcast of a pair of factors X_a, X_b (a = ct, b = ct+1; X_b = 0 past the last lane):
  // stage A selects them, stage B forms s1 = X_a + X_b and s2 = X_a X_b (one multiplier for
  // all lanes), so that (1 + X_a x)(1 + X_b x) = 1 + s1 x + s2 x^2.
  sym_t xa_a;
  sym_t xb_a;
  logic [E_W-1:0] ta_a;
  logic [E_W-1:0] tb_a;
  logic av;
  sym_t xa_b;
  sym_t xb_b;
  logic [E_W-1:0] ta_b;
  logic [E_W-1:0] tb_b;
  sym_t s1_b;
  sym_t s2_b;
  logic xv;
  logic fv;
  logic issue;  // broadcast the pair at ct this cycle
  logic chain_done;  // last product of the chain this cycle
  logic [PW_W-1:0] pe;  // power exponent bits still to apply
  logic [FC_W-1:0] fc;
  logic ferm_last;
  logic fin_go;
  logic rl_busy;
  logic bad_dup;
  logic go_ready;
  logic chk_go;  // the list verdict is known: jobfail and cst_bad
  logic chk_bad;
  // division
  logic dv_run;  // issuing steps
  logic dv_v;  // a step in the lanes
  logic dv_first;
  logic dv_end;  // last step issued this cycle
  logic dv_iss;  // a step issued this cycle
  logic [E_W-1:0] dv_idx;  // its index
  logic [E_W-1:0] dv_i;  // next step
  logic [E_W-1:0] dv_nd;  // steps ceil(e/2)
  logic [E_W-1:0] dv_s;  // step in the lanes: upward coefficient s, downward e-1-s
  logic [E_W-1:0] dv_su;  // e-1-s
  logic [E_W-1:0] dv_sg;  // e-s
  sym_t gb_bu;  // Gamma_s
  sym_t gb_td;  // Gamma_(e-s)
  sym_t gb_mid;  // Gamma_(e-floor(e/2)), the middle entry of gr
  sym_t [NE-1:0] gbu_nx;
  sym_t [NE-1:0] gtd_nx;

  assign chain_go = (st == C_DRAIN) && !cv_busy && (cnt != '0);
  assign issue = (chain_go || st == C_CHAIN) && (ct < ec);
  assign chain_done = (st == C_CHAIN) && (ct >= ec) && !av && !xv && fv;
  assign ferm_last  = (st == C_FERM) && (fc == ((jb_fld == FIELD_GF10) ? FC_W'(GF10_M - 2) :
                                                                          FC_W'(GF8_M - 2)));
  // The division's first step is issued with the chain done (Gamma is final in that cycle).
  assign dv_nd = (ec + E_W'(1)) >> 1;
  assign dv_iss = chain_done || dv_run;
  assign dv_idx = chain_done ? '0 : dv_i;
  assign dv_end = dv_iss && (dv_idx + E_W'(1) >= dv_nd);
  // The last division step may be in the lanes in the cycle of fin_go: its rows are written
  // in that cycle, before the constants are used.
  assign fin_go = (st == C_FIN) && (pe == '0) && !rl_busy && !dv_run;
  assign go_ready = fin_go || ((st == C_DRAIN) && !cv_busy && (cnt == '0));
  // The chain's products are in dd in the first Fermat cycle: a repeated position is known.
  assign chk_go = ((st == C_FERM) && (fc == '0)) || ((st == C_DRAIN) && !cv_busy && (cnt == '0));

  always_comb begin
    bad_dup = 1'b0;
    for (int j = 0; j < NE; j++) begin
      if (lmask[j] && dd[j] == '0) bad_dup = 1'b1;
    end
  end
  assign chk_bad = bad_rng || (int'(cnt) > int'(jb_nk)) || ((st == C_FERM) && bad_dup);

  // Chain factor of lane j for the pair (a, b): 1 + s1 y + s2 y^2, y = X_j^-1; the lane's own
  // factor is left out: for j = a it is 1 + X_b y, for j = b 1 + X_a y.
  sym_t [NE-1:0] f_s1;
  sym_t [NE-1:0] f_s2;
  sym_t [NE-1:0] g_m1;  // Gamma_q (lane q holds Gamma_(q+1))
  sym_t [NE-1:0] g_m2;  // Gamma_(q-1)

  always_comb begin
    for (int j = 0; j < NE; j++) begin
      if (ta_b == E_W'(j)) begin
        f_s1[j] = xb_b;
        f_s2[j] = '0;
      end else if (tb_b == E_W'(j)) begin
        f_s1[j] = xa_b;
        f_s2[j] = '0;
      end else begin
        f_s1[j] = s1_b;
        f_s2[j] = s2_b;
      end
      g_m1[j] = (j == 0) ? sym_t'(1) : gl[(j>0)?j-1 : 0];
      g_m2[j] = (j == 0) ? sym_t'(0) : ((j == 1) ? sym_t'(1) : gl[(j>1)?j-2 : 0]);
    end
  end

  // Multiplier operands. In the chain: 0 and 3 the two terms of the factor, s1 y and s2 y^2;
  // 1 D_j * factor one stage later; 2 and C the locator build, Gamma_(q+1) + s1 Gamma_q +
  // s2 Gamma_(q-1). After it: 0 the upward division X_j * g_(s-1), 3 the downward one
  // X_j^-1 * (Gamma_(e-s) + g_(e-s)), 1 the Fermat product, C the power step, then
  // c_j = power * D_j^-1.
  always_comb begin
    for (int j = 0; j < NE; j++) begin
      m_a[j][0] = (st == C_CHAIN) ? f_s1[j] : xr[j];
      m_b[j][0] = (st == C_CHAIN) ? xi[j] : (dv_first ? sym_t'(0) : gbu[j]);
      m_a[j][1] = dd[j];
      m_b[j][1] = (st == C_FERM) ? gf_sq(fm[j], jb_fld) : fm[j];
      m_a[j][2] = s1_b;
      m_b[j][2] = g_m1[j];
      m_a[j][3] = (st == C_CHAIN) ? f_s2[j] : xi[j];
      m_b[j][3] = (st == C_CHAIN) ?
          gf_sq(xi[j], jb_fld) : (gb_td ^ (dv_first ? sym_t'(0) : gtd[j]));
      mc_a[j] = (st == C_CHAIN) ? s2_b : pw[j];
      mc_b[j] = (st == C_CHAIN) ? g_m2[j] : ((st == C_FIN && pe == '0) ? dd[j] : pb[j]);
      gbu_nx[j] = gb_bu ^ m_p[j][0];
      gtd_nx[j] = m_p[j][3];
    end
  end

  // Chain control: broadcast index and pipeline valid bits. The power runs after the chain
  // (its multiplier builds the locator during the chain).
  always_ff @(posedge clk) begin
    if (rst) begin
      ct <= '0;
      av <= 1'b0;
      xv <= 1'b0;
      fv <= 1'b0;
      fc <= '0;
      pe <= '0;
    end else begin
      fv <= xv;
      xv <= av;
      av <= issue;
      if (first_fire) ct <= '0;
      else if (issue) ct <= ct + E_W'(2);
      if (chain_done) pe <= PW_W'(jb_fcr) + PW_W'(cnt) - PW_W'(1);
      else pe <= pe >> 1;
      if (st == C_FERM) fc <= fc + FC_W'(1);
      else fc <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      xa_a <= xr[ct[RK_W-1:0]];
      xb_a <= (ct + E_W'(1) < ec) ? xr[RK_W'(ct+E_W'(1))] : sym_t'(0);
      ta_a <= ct;
      tb_a <= (ct + E_W'(1) < ec) ? ct + E_W'(1) : E_W'(NE);
    end
    if (av) begin
      xa_b <= xa_a;
      xb_b <= xb_a;
      ta_b <= ta_a;
      tb_b <= tb_a;
      s1_b <= xa_a ^ xb_a;
      s2_b <= gf_mul(xa_a, xb_a, jb_fld);
    end
  end

  // Division control: a step issued in cycle d fetches Gamma_s and Gamma_(e-s) (registers);
  // the lanes compute in d+1. ceil(e/2) steps cover the rows from both ends; the first also
  // fetches the middle entry of gr, which an even e leaves to neither end.
  always_ff @(posedge clk) begin
    if (rst) begin
      dv_run <= 1'b0;
      dv_v   <= 1'b0;
    end else begin
      dv_run <= dv_iss && !dv_end;
      dv_v   <= dv_iss;
    end
  end

  always_ff @(posedge clk) begin
    if (dv_iss) begin
      dv_i     <= dv_idx + E_W'(1);
      dv_s     <= dv_idx;
      dv_su    <= ec - E_W'(1) - dv_idx;
      dv_sg    <= ec - dv_idx;
      dv_first <= (dv_idx == '0);
      gb_bu    <= sym_t'(1);
      gb_td    <= sym_t'(1);
      gb_mid   <= sym_t'(1);
      for (int t = 1; t <= NE; t++) begin
        if (int'(dv_idx) == t) gb_bu <= gl[t-1];
        if (int'(ec) - int'(dv_idx) == t) gb_td <= gl[t-1];
        if (int'(ec) - (int'(ec) >> 1) == t) gb_mid <= gl[t-1];
      end
    end
  end

  // Lane datapath registers.
  always_ff @(posedge clk) begin
    for (int j = 0; j < NE; j++) begin
      if (first_fire) gl[j] <= '0;
      else if (xv) gl[j] <= gl[j] ^ m_p[j][2] ^ mc_p[j];
      if (chain_done) begin
        pw[j] <= sym_t'(1);
        pb[j] <= xi[j];
      end
      if (chain_go) begin
        dd[j] <= sym_t'(1);
      end else begin
        if (xv) fm[j] <= sym_t'(1) ^ m_p[j][0] ^ m_p[j][3];
        if (fv) dd[j] <= m_p[j][1];
        if (st == C_FERM) begin
          if (fc == '0) begin
            dd[j] <= gf_sq(dd[j], jb_fld);
            fm[j] <= gf_sq(dd[j], jb_fld);
          end else begin
            dd[j] <= m_p[j][1];
            fm[j] <= gf_sq(fm[j], jb_fld);
          end
        end
        if (pe != '0) begin
          if (pe[0]) pw[j] <= mc_p[j];
          pb[j] <= gf_sq(pb[j], jb_fld);
        end
      end
      if (dv_v) begin
        gbu[j] <= gbu_nx[j];
        gtd[j] <= gtd_nx[j];
      end
      if (fin_go) cc[j] <= mc_p[j];
    end
  end

  // Coefficient rows and the check row: the downward step s writes w_j(s) and gr(s), the upward
  // step writes w_j(e-1-s) and gr(e-s); where both meet they write the same value.
  always_ff @(posedge clk) begin
    for (int u = 0; u < NE; u++) begin
      if (dv_v && E_W'(u) == dv_s) begin
        for (int j = 0; j < NE; j++) wr_c[j][u] <= gtd_nx[j];
      end else if (dv_v && E_W'(u) == dv_su) begin
        for (int j = 0; j < NE; j++) wr_c[j][u] <= gbu_nx[j];
      end
      if (go_ready && cnt == '0) gr[u] <= (u == 0) ? sym_t'(1) : sym_t'(0);
      else if (dv_v && dv_first && E_W'(u) == (ec >> 1)) gr[u] <= gb_mid;
      else if (dv_v && E_W'(u) == dv_s) gr[u] <= gb_td;
      else if (dv_v && E_W'(u) == dv_sg) gr[u] <= gb_bu;
    end
  end

  // ---------------------------------------------------------------- row list
  logic rl_run;
  logic [NROWS-1:0] rm;  // rows still to list
  logic [NROWS-1:0] rm_low;  // lowest set bit of rm
  logic [NROWS-1:0] rm_below;  // some bit of rm below this one
  logic [NROWS-1:0] oh;
  logic ohv;
  logic [ROW_W-1:0] oh_row;
  logic [NR_W-1:0] kk;  // rows listed
  logic [NE-1:0][ROW_W-1:0] rl;

  // Lowest set bit by a log-depth prefix OR (the loop rm -> rm holds only this and a mask).
  always_comb begin
    rm_below = rm << 1;
    for (int s = 1; s < NROWS; s = s * 2) begin
      rm_below = rm_below | (rm_below << s);
    end
    rm_low = rm & ~rm_below;
  end

  always_comb begin
    oh_row = '0;
    for (int b = 0; b < NROWS; b++) begin
      if (oh[b]) oh_row = oh_row | ROW_W'(b);
    end
  end

  assign rl_busy = rl_run || ohv;

  always_ff @(posedge clk) begin
    if (rst) begin
      rl_run <= 1'b0;
      ohv    <= 1'b0;
      kk     <= '0;
    end else if (chain_go) begin
      rl_run <= (rmask != '0);
      ohv    <= 1'b0;
      kk     <= '0;
    end else begin
      rl_run <= rl_run && ((rm & ~rm_low) != '0);
      ohv    <= rl_run;
      if (ohv) kk <= kk + NR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (chain_go) rm <= rmask;
    else if (rl_run) rm <= rm & ~rm_low;
    if (rl_run) oh <= rm_low;
    if (st == C_DRAIN) rl[0] <= '0;
    if (ohv) begin
      if (int'(kk) < NE) rl[kk[RK_W-1:0]] <= oh_row;
      for (int j = 0; j < NE; j++) begin
        if (oh[row[j]]) rank[j] <= kk[RK_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- state
  always_comb begin
    st_nx = st;
    unique case (st)
      C_IDLE:  if (first_fire) st_nx = (pl_cfg.punct != '0) ? C_PUNCT : C_LIST;
      C_PUNCT: if (punct_last) st_nx = C_LIST;
      C_LIST:  if (pl_fire && plist.last) st_nx = C_DRAIN;
      C_DRAIN: begin
        if (chain_go) st_nx = C_CHAIN;
        else if (go_ready) st_nx = C_READY;
      end
      C_CHAIN: if (chain_done) st_nx = C_FERM;
      C_FERM:  if (ferm_last) st_nx = C_FIN;
      C_FIN:   if (fin_go) st_nx = C_READY;
      C_READY: if (cst_release) st_nx = C_IDLE;
      default: st_nx = C_IDLE;
    endcase
  end


  always_ff @(posedge clk) begin
    if (rst) st <= C_IDLE;
    else st <= st_nx;
  end

  // ---------------------------------------------------------------- outputs
  logic bad_r;
  logic [CNT_W-1:0] ii_nx;  // codeword spacing: array steps or rows
  logic [CNT_W-1:0] hcnt_nx;  // array steps R
  logic [E_W-1:0] terms;  // terms of the longest dot product: e, or e+1 with spare checks
  logic jf_v;

  // Value lanes have e terms; check lanes (e < n-k) e+1; R = max(1, ceil(terms/4)).
  assign terms   = (int'(ec) < int'(jb_nk)) ? ec + E_W'(1) : ec;
  assign hcnt_nx = (terms < E_W'(5)) ? CNT_W'(1) : CNT_W'((terms + E_W'(3)) >> 2);

  always_comb begin
    ii_nx = CNT_W'(kk);
    if (hcnt_nx > ii_nx) ii_nx = hcnt_nx;
  end

  // Check lane q holds the spare errata syndrome i = 2*T_MAX-1-q, i < n-k-e.
  always_comb begin
    for (int q = 0; q < NE; q++) begin
      cmask[q] = (int'(ec) < int'(jb_nk)) && (q + int'(jb_nk) >= NE + int'(ec));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      bad_r <= 1'b0;
      jf_v  <= 1'b0;
    end else begin
      jf_v <= chk_go && chk_bad;
      if (chk_go) bad_r <= chk_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (go_ready) begin
      cst_e         <= CNT_W'(cnt);
      cst_unchecked <= (CNT_W'(cnt) == jb_nk);
      cst_hcnt      <= hcnt_nx;
      cst_cmask     <= cmask;
      cst_nrows     <= (cnt == '0) ? NR_W'(1) : kk;
      cst_ii        <= (cnt == '0) ? CNT_W'(1) : ii_nx;
    end
  end

  assign cst_busy       = (st != C_READY);
  assign cst_ready      = (st == C_READY);
  assign cst_slot       = jb_slot;
  assign cst_bad        = bad_r;
  assign cst_fld        = jb_fld;
  assign cst_lmask      = lmask;
  assign cst_w          = wr_c;
  assign cst_gr         = gr;
  assign cst_c          = cc;
  assign cst_rank       = rank;
  assign cst_lane       = lane;
  assign cst_rl         = rl;

  assign jobfail.valid  = jf_v;
  assign jobfail.slot   = jb_slot;
  assign jobfail.status = CPL_BAD_LIST;
endmodule
