// ers_kes: key-equation solver of one codeword at a time: erasure-seeded RiBM systolic array of
// 3t+1 cells (t = T_MAX), plain-syndrome division and evaluator for erasure codewords.
// The array runs R = (n-k)-e iterations on the modified syndromes T shifted down by e, with the
// locator and scratch parts seeded by Gamma at cell t+R; the final errata locator lands in
// cells t..3t. With e = 0 the low cells hold the high-order evaluator. With e > 0 the
// evaluator is formed from the locator and the plain syndromes S = T/Gamma (ers_kes_div,
// running beside the iterations) by ers_kes_eval, started by the last iteration.
// Latency, in handshake to the result offered on out (L = errors found by the iterations):
//   e = 0: n-k+1 cycles; 0 < e < n-k: n-k+max(L,1); e = n-k: n-k+1; overflow: 1.
// The bank's output register takes the result at the end of the first cycle it is offered
// and its turn has come, so out.valid of the bank follows one cycle later.
// Handshakes: in valid/ready, one codeword per transfer; in.ready is a register (the solver is
// idle) and in_ready_next its next value. out is a result port for the bank's output register:
// valid is decoded from the state register, the payload comes from the array, the flags and,
// for e > 0, the evaluator's last step; all of it holds while valid and not ready.
module ers_kes #(
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input  logic            clk,
    input  logic            rst,
    // modified syndromes, erasure locator and erasure count of one codeword
           ers_kes_if.dst   in,
    // profile table: n-k and field of the codeword's profile
           ers_prof_if.user prof,
    // value in.ready takes in the next cycle (the bank registers its own copy)
    output logic            in_ready_next,
    // errata locator and high-order evaluator, offered to the bank's output register
           ers_loc_if.src   out
);
  import ers_pkg::*;

  localparam int NC = 3 * T_MAX + 1;  // array cells 0..3t
  localparam int NS = 2 * T_MAX;  // syndromes and evaluator coefficients
  localparam int NL = 2 * T_MAX + 1;  // locator coefficients
  localparam int LOC = T_MAX;  // cell of the final locator's constant term
  localparam int K_W = CNT_W + 1;  // signed step counter k = r - 2L of the error part
  localparam int OFS_W = $clog2(NC);  // seed offset t+R, up to 3t
  localparam logic [NL-1:0][SYM_W-1:0] UNIT_LAMBDA = (NL * SYM_W)'(1);  // lambda = 1

  if (T_MAX < 1) begin : g_bad_t_max
    $fatal(1, "ers_kes: T_MAX must be at least 1");
  end
  if (2 * T_MAX >= (1 << CNT_W)) begin : g_bad_cnt_w
    $fatal(1, "ers_kes: 2*T_MAX must fit the count width CNT_W");
  end
  if (N_PROFILES < 1 || N_PROFILES > (1 << PROF_W)) begin : g_bad_profiles
    $fatal(1, "ers_kes: N_PROFILES must be 1..2^PROF_W");
  end

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,  // waiting for a codeword (in.ready)
    ST_BM       = 3'd1,  // RiBM iterations
    ST_BM_DONE  = 3'd2,  // e = 0: array final, result offered
    ST_EV_START = 3'd3,  // e = n-k (no iteration): first evaluator syndrome read
    ST_EVAL     = 3'd4,  // evaluator steps; the last one is offered as the result
    ST_OVF      = 3'd5   // erasure overflow: uncorrectable result offered
  } state_e;

  // ---------------------------------------------------------------- input decode
  logic [CNT_W-1:0] in_nk;
  field_e in_fld;
  logic in_ovf;
  logic [CNT_W-1:0] in_iters;
  logic fire_in;
  logic in_ready_q;

  assign in_nk = prof.nk[in.ctx.prof];
  assign in_fld = prof.cfg[in.ctx.prof].field;
  // More erasures than n-k are an overflow even if the flag were missing.
  assign in_ovf = in.overflow || (in.n_era > in_nk);
  assign in_iters = in_nk - in.n_era;
  assign fire_in = in.valid && in_ready_q;
  assign in.ready = in_ready_q;

  // ---------------------------------------------------------------- array initialization
  // Cells 0..R-1: T_e..T_(n-k-1) (T shifted down by e); cells t+R..t+n-k: Gamma_0..Gamma_e
  // (locator and scratch seed); zero elsewhere. The two ranges never overlap.
  logic [NS-1:0][SYM_W-1:0] tsyn_dn;
  logic [NC-1:0][SYM_W-1:0] gamma_up;
  logic [NC-1:0][SYM_W-1:0] load_val;
  logic [OFS_W-1:0] seed_ofs;

  assign seed_ofs = OFS_W'(LOC) + OFS_W'(in_iters);

  // Symbol-granular barrel shifts, one stage per bit of the shift amount.
  always_comb begin
    tsyn_dn = in.tsyn;
    for (int b = 0; b < CNT_W; b++) begin
      if (in.n_era[b]) begin
        for (int i = 0; i < NS; i++) begin
          if (i + (1 << b) < NS) tsyn_dn[i] = tsyn_dn[i+(1<<b)];
          else tsyn_dn[i] = '0;
        end
      end
    end
  end

  always_comb begin
    gamma_up = '0;
    for (int j = 0; j < NL; j++) begin
      if (CNT_W'(j) <= in.n_era) gamma_up[j] = in.gamma[j];
    end
    for (int b = 0; b < OFS_W; b++) begin
      if (seed_ofs[b]) begin
        for (int i = NC - 1; i >= 0; i--) begin
          if (i >= (1 << b)) gamma_up[i] = gamma_up[i-(1<<b)];
          else gamma_up[i] = '0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NC; i++) begin
      load_val[i] = gamma_up[i];
      if (i < NS && CNT_W'(i) < in_iters) load_val[i] = load_val[i] | tsyn_dn[i];
    end
  end

  // ---------------------------------------------------------------- codeword attributes
  field_e fld_q;
  logic [CNT_W-1:0] nk_q;
  logic [CNT_W-1:0] nera_q;
  logic [CNT_W-1:0] iters_q;
  cw_ctx_t ctx_q;

  always_ff @(posedge clk) begin
    if (fire_in) begin
      fld_q   <= in_fld;
      nk_q    <= in_nk;
      nera_q  <= in.n_era;
      iters_q <= in_iters;
      ctx_q   <= in.ctx;
    end
  end

  // ---------------------------------------------------------------- state
  state_e st;
  state_e st_next;
  logic [CNT_W-1:0] left_q;  // iterations left (ST_BM) or evaluator steps left (ST_EVAL)
  logic res_offer;  // result on out (decoded from the state register)
  logic res_take;  // the bank's output register takes it in this cycle
  logic bm_iter;
  logic bm_last;
  logic ev_last;
  logic ev_step;
  logic ev_clear;

  assign bm_iter   = (st == ST_BM);
  assign bm_last   = bm_iter && (left_q == CNT_W'(1));
  assign ev_last   = (st == ST_EVAL) && (left_q == CNT_W'(1));
  assign res_offer = (st == ST_BM_DONE) || ev_last || (st == ST_OVF);
  assign res_take  = res_offer && out.ready;
  // The last evaluator step is the result itself, so it waits until it is taken.
  assign ev_step   = (st == ST_EVAL) && (!ev_last || out.ready);
  assign ev_clear  = (bm_last && nera_q != '0) || (st == ST_EV_START);

  always_comb begin
    st_next = st;
    unique case (st)
      ST_IDLE: begin
        if (fire_in) begin
          if (in_ovf) st_next = ST_OVF;
          else if (in_iters != '0) st_next = ST_BM;
          else if (in.n_era != '0) st_next = ST_EV_START;
          else st_next = ST_BM_DONE;
        end
      end
      ST_BM: if (bm_last) st_next = (nera_q == '0) ? ST_BM_DONE : ST_EVAL;
      ST_BM_DONE: if (res_take) st_next = ST_IDLE;
      ST_EV_START: st_next = ST_EVAL;
      ST_EVAL: if (res_take) st_next = ST_IDLE;
      ST_OVF: if (res_take) st_next = ST_IDLE;
      default: st_next = ST_IDLE;
    endcase
  end

  assign in_ready_next = !rst && (st_next == ST_IDLE);

  always_ff @(posedge clk) begin
    if (rst) begin
      st <= ST_IDLE;
      in_ready_q <= 1'b0;
    end else begin
      st <= st_next;
      in_ready_q <= in_ready_next;
    end
  end

  // ---------------------------------------------------------------- RiBM control
  // Error-part Berlekamp-Massey on the shifted modified syndromes: k = r - 2L starts at 0.
  // In terms of the errata length L + e and the global step r + e this is the counter
  // (r + e) - 2(L + e), which starts at -e, swapping while it is at least -e.
  logic [NC-1:0][SYM_W-1:0] delta;
  logic [NC-1:0][SYM_W-1:0] delta_next;
  sym_t gamma_q;
  logic signed [K_W-1:0] k_q;
  logic [CNT_W-1:0] bm_len_q;  // L of the error part
  logic [CNT_W-1:0] errata_len_q;  // L + e, the BM length of the errata locator
  logic [CNT_W-1:0] r_q;  // iteration index
  logic swap;
  logic [CNT_W-1:0] bm_len_swap;

  assign swap = (delta[0] != '0) && !k_q[K_W-1];
  assign bm_len_swap = r_q + CNT_W'(1) - bm_len_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      k_q <= '0;
      bm_len_q <= '0;
      r_q <= '0;
    end else if (fire_in) begin
      k_q <= '0;
      bm_len_q <= '0;
      r_q <= '0;
    end else if (bm_iter) begin
      r_q <= r_q + CNT_W'(1);
      if (swap) begin
        k_q <= -k_q - K_W'(1);
        bm_len_q <= bm_len_swap;
      end else begin
        k_q <= k_q + K_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire_in) gamma_q <= sym_t'(1);
    else if (bm_iter && swap) gamma_q <= delta[0];
  end

  always_ff @(posedge clk) begin
    if (rst) errata_len_q <= '0;
    else if (fire_in) errata_len_q <= in.n_era;
    else if (bm_iter && swap) errata_len_q <= nera_q + bm_len_swap;
  end

  // ---------------------------------------------------------------- systolic array
  for (genvar c = 0; c < NC; c++) begin : g_cell
    sym_t delta_right;
    if (c + 1 < NC) begin : g_inner
      assign delta_right = delta[c+1];
    end else begin : g_last
      assign delta_right = '0;
    end

    ers_kes_pe u_pe (
        .clk        (clk),
        .fld        (fld_q),
        .load       (fire_in),
        .load_val   (load_val[c]),
        .iter       (bm_iter),
        .swap       (swap),
        .gamma      (gamma_q),
        .delta0     (delta[0]),
        .delta_right(delta_right),
        .delta      (delta[c]),
        .delta_next (delta_next[c])
    );
  end

  // ---------------------------------------------------------------- plain syndromes
  // The evaluator's first syndrome index m0 = R - max(L, 1) depends on the last iteration's
  // swap. Both candidates are registers in that cycle and the swap picks one: no swap keeps L
  // (m0 = R - max(L, 1), tracked in m0_keep); a swap makes L' = R - L >= 1 (m0 = L). m0 <= R-1,
  // so S_m0 is stored by then. Later steps read S_m0+1, ... one cycle after they are stored.
  // m0_keep follows every swap: R - L' with L' = r + 1 - L >= 1.
  logic [CNT_W-1:0] m0_keep;
  logic [CNT_W-1:0] m0_swap;
  logic [CNT_W-1:0] s_idx_q;
  logic [CNT_W-1:0] rd_a_idx;
  sym_t rd_a_data;
  sym_t rd_b_data;
  sym_t s_q;

  assign m0_swap = bm_len_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      m0_keep <= '0;
    end else if (fire_in) begin
      m0_keep <= in_iters - CNT_W'(1);
    end else if (bm_iter && swap) begin
      m0_keep <= iters_q - bm_len_swap;
    end
  end
  assign rd_a_idx = bm_iter ? m0_keep : s_idx_q;

  ers_kes_div #(
      .T_MAX(T_MAX)
  ) u_div (
      .clk       (clk),
      .rst       (rst),
      .load      (fire_in),
      .load_fld  (in_fld),
      .load_tsyn (in.tsyn),
      .load_gamma(in.gamma[NS-1:1]),
      .load_steps((in.n_era != '0 && !in_ovf) ? in_nk - CNT_W'(1) : '0),
      .rd_a_idx  (rd_a_idx),
      .rd_a_data (rd_a_data),
      .rd_b_idx  (m0_swap),
      .rd_b_data (rd_b_data)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      s_idx_q <= '0;
    end else if (fire_in) begin
      s_idx_q <= '0;
    end else if (bm_last) begin
      s_idx_q <= (swap ? m0_swap : m0_keep) + CNT_W'(1);
    end else if ((st == ST_EV_START) || ev_step) begin
      s_idx_q <= s_idx_q + CNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (bm_last) s_q <= swap ? rd_b_data : rd_a_data;
    else if ((st == ST_EV_START) || ev_step) s_q <= rd_a_data;
  end

  // Iterations left, then evaluator steps left: n-k - m0.
  always_ff @(posedge clk) begin
    if (rst) begin
      left_q <= '0;
    end else if (fire_in) begin
      left_q <= in_iters;
    end else if (bm_last) begin
      left_q <= nk_q - (swap ? m0_swap : m0_keep);
    end else if (st == ST_EV_START) begin
      left_q <= nk_q;
    end else if (bm_iter || ev_step) begin
      left_q <= left_q - CNT_W'(1);
    end
  end

  // ---------------------------------------------------------------- evaluator
  logic [NS-1:0][SYM_W-1:0] acc_next;

  ers_kes_eval #(
      .T_MAX(T_MAX)
  ) u_eval (
      .clk     (clk),
      .fld     (fld_q),
      .clear   (ev_clear),
      .step    (ev_step),
      .s       (s_q),
      .lambda  (delta[LOC+NS:LOC+1]),
      .acc_next(acc_next)
  );

  // ---------------------------------------------------------------- result
  // Degree of the final locator (cells t..3t, stable from the end of the iterations) and the
  // degree failure test: deg != L + e, or 2(L + e) - e = 2L + e > n-k. The nonzero flags of
  // the locator cells are registered with every iteration (from the values it writes), and in
  // ST_EV_START for a codeword without iterations, so both start from flops. The degree is a
  // leading-one detector in OR trees (coefficient j leads when it is nonzero and every
  // coefficient above it is zero; each degree bit ORs the leading flags that have it); the
  // test deg == L + e checks the flag at L + e and no flag above it, without the degree.
  // A Berlekamp-Massey locator has no coefficient above its length; the second check only
  // guards that.
  logic [NL-1:0] lam_nz;
  logic [NL-1:0] lam_lead;

  // Coefficient indices that have bit b set (constant per bit).
  function automatic logic [NL-1:0] deg_bit_mask(input int b);
    logic [NL-1:0] m;
    for (int j = 0; j < NL; j++) m[j] = ((j >> b) & 1) == 1;
    return m;
  endfunction

  logic [NL-1:0] len_eq;  // coefficient index equal to L + e
  logic [NL-1:0] len_gt;  // coefficient index above L + e
  logic [CNT_W-1:0] lam_deg_c;
  logic deg_at_len;  // coefficient L + e nonzero
  logic deg_above_len;  // a nonzero coefficient above L + e
  logic fail_c;
  logic [NS-1:0][SYM_W-1:0] omega_src;

  always_ff @(posedge clk) begin
    if (fire_in) begin
      lam_nz <= '0;
    end else if (bm_iter) begin
      for (int j = 0; j < NL; j++) lam_nz[j] <= (delta_next[LOC+j] != '0);
    end else if (st == ST_EV_START) begin
      for (int j = 0; j < NL; j++) lam_nz[j] <= (delta[LOC+j] != '0);
    end
  end

  always_comb begin
    for (int j = 0; j < NL; j++) begin
      lam_lead[j] = ((lam_nz >> j) == NL'(1));
      len_eq[j]   = (CNT_W'(j) == errata_len_q);
      len_gt[j]   = (CNT_W'(j) > errata_len_q);
    end
    for (int b = 0; b < CNT_W; b++) begin
      lam_deg_c[b] = |(lam_lead & deg_bit_mask(b));
    end
    deg_at_len = |(lam_nz & len_eq);
    deg_above_len = |(lam_nz & len_gt);
  end

  // After the R iterations k = R - 2L, so 2L + e > n-k is the sign of k.
  assign fail_c = !deg_at_len || deg_above_len || k_q[K_W-1];

  // e = 0: the evaluator is in cells 0..t-1 (the locator occupies t and above).
  always_comb begin
    omega_src = '0;
    if (st == ST_EVAL) begin
      omega_src = acc_next;
    end else if (st == ST_BM_DONE) begin
      omega_src[LOC-1:0] = delta[LOC-1:0];
    end
  end

  // The result port: constants for an overflow codeword, else the array and the flags.
  always_comb begin
    out.valid    = res_offer;
    out.n_era    = nera_q;
    out.ctx      = ctx_q;
    out.lambda   = delta[LOC+NL-1:LOC];
    out.omega    = omega_src;
    out.lam_deg  = lam_deg_c;
    out.fail     = fail_c;
    out.overflow = 1'b0;
    if (st == ST_OVF) begin
      out.lambda   = UNIT_LAMBDA;
      out.omega    = '0;
      out.lam_deg  = '0;
      out.fail     = 1'b0;
      out.overflow = 1'b1;
    end
  end
endmodule
