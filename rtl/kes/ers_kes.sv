// ers_kes: key-equation solver of one codeword at a time: erasure-seeded RiBM systolic array of
// 4t+1 cells (t = T_MAX): the 3t+1 cells of the RiBM and t more on the evaluator side, because
// the errata evaluator of a codeword with erasures has up to 2t coefficients.
// Input: Q = coefficients e..e+(n-k)-1 of Gamma(x)S(x) (cells 0..2t-1) and Gamma (cells
// 2t+R..2t+n-k, R = (n-k)-e). R iterations; the errata locator lands in cells 2t..4t and the
// high-order errata evaluator in cells 0..2t-1, for every e. With e = 0 the first iteration
// runs in the load cycle on the input, with the multipliers of the idle array. The result is
// the value the last iteration writes: it goes straight to the bank's output register, with
// its degree and failure predicted from registered nonzero flags (exact unless both terms of
// the leading coefficient are nonzero: then hazard is set and the bank corrects them from its
// registered copy). The last iteration runs only in a cycle in which the bank has promised to
// take the result (res_sure, one cycle ahead), so a result never waits in the array.
// Latency, in handshake (cycle 0) to the result offered: e = 0: n-k-1 cycles; e > 0:
// max(R, 1); overflow: 1; plus any wait for the promise.
// Handshakes: in valid/ready, one codeword per transfer; in.ready is a register and
// in_ready_next its next value: high when the solver is idle, and in the cycle of a promised
// last iteration (the next codeword loads while the result leaves). out.valid is only high
// when out.ready is (the promise).
module ers_kes #(
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input  logic                                 clk,
    input  logic                                 rst,
    // errata syndromes, erasure locator and erasure count of one codeword
           ers_kes_if.dst                        in,
    // profile table: n-k and field of the codeword's profile
           ers_prof_if.user                      prof,
    // the bank takes a result offered in the next cycle in that cycle
    input  logic                                 res_sure,
    // value in.ready takes in the next cycle (the bank registers its own copy)
    output logic                                 in_ready_next,
    // errata locator and high-order evaluator, offered to the bank's output register
           ers_loc_if.src                        out,
    // with out: degree and failure to be corrected by the bank (a tie at the predicted top),
    // the errata BM length L+e and the step-counter failure (2L+e > n-k) they are tested with
    output logic                                 out_hazard,
    output logic            [ers_pkg::CNT_W-1:0] out_len,
    output logic                                 out_kfail
);
  import ers_pkg::*;

  localparam int NS = 2 * T_MAX;  // syndromes and evaluator coefficients, cells 0..2t-1
  localparam int NL = 2 * T_MAX + 1;  // locator coefficients
  localparam int LOC = 2 * T_MAX;  // cell of the final locator's constant term
  localparam int NC = LOC + NL;  // array cells 0..4t
  localparam int K_W = CNT_W + 1;  // signed step counter k = r - 2L of the error part
  // Overflow seed: 1 in cell 2t+1, so that one iteration (delta_0 = 0, gamma = 1) leaves
  // lambda = 1 and omega = 0.
  localparam logic [NC-1:0][SYM_W-1:0] OVF_SEED = (NC * SYM_W)'(1) << ((LOC + 1) * SYM_W);
  localparam logic signed [K_W-1:0] K_ONE = K_W'(1);

  if (T_MAX < 1) begin : g_bad_t_max
    $fatal(1, "ers_kes: T_MAX must be at least 1");
  end
  if (2 * T_MAX >= (1 << CNT_W)) begin : g_bad_cnt_w
    $fatal(1, "ers_kes: 2*T_MAX must fit the count width CNT_W");
  end
  if (N_PROFILES < 1 || N_PROFILES > (1 << PROF_W)) begin : g_bad_profiles
    $fatal(1, "ers_kes: N_PROFILES must be 1..2^PROF_W");
  end

  typedef enum logic {
    ST_IDLE = 1'b0,  // waiting for a codeword
    ST_BM   = 1'b1   // RiBM iterations; the last one is the result
  } state_e;

  // ---------------------------------------------------------------- input decode
  logic [CNT_W-1:0] in_nk;
  field_e in_fld;
  logic in_ovf;
  logic in_first;  // no erasure: the first iteration runs in the load cycle
  logic [CNT_W-1:0] in_iters;
  logic [CNT_W-1:0] in_left;  // iterations after the load cycle
  logic fire_in;
  logic in_ready_q;
  state_e st;
  state_e st_next;
  logic first_q;  // idle (state register): the multipliers take the input

  assign in_nk = prof.nk[in.ctx.prof];
  assign in_fld = prof.cfg[in.ctx.prof].field;
  // More erasures than n-k are an overflow even if the flag were missing.
  assign in_ovf = in.overflow || (in.n_era > in_nk);
  assign in_iters = in_nk - in.n_era;
  // The first iteration in the load cycle needs the multipliers, free only while idle; n-k of
  // at least 2 leaves at least one iteration after it.
  assign in_first = !in.overflow && (in.n_era == '0) && (in_nk > CNT_W'(1)) && first_q;
  // Iterations after the load: at least one, the result being the last iteration's value
  // (R = 0 and overflow codewords load their seed one cell up and shift it down once).
  always_comb begin
    if (in_ovf) in_left = CNT_W'(1);
    else if (in_first) in_left = in_nk - CNT_W'(1);
    else if (in_iters == '0) in_left = CNT_W'(1);
    else in_left = in_iters;
  end
  assign fire_in  = in.valid && in_ready_q;
  assign in.ready = in_ready_q;

  // ---------------------------------------------------------------- array initialization
  // Cells 0..2t-1: Q; cells 2t+R..2t+n-k: Gamma_0..Gamma_e (locator and scratch seed); zero
  // elsewhere in the locator part. Q is zero at and above n-k (the interface), so the parts
  // never overlap and the evaluator cells only ever see Gamma*S.
  logic [NL-1:0][SYM_W-1:0] gamma_up;
  logic [NC-1:0][SYM_W-1:0] seed;
  logic [NC-1:0][SYM_W-1:0] seed_ld;  // seed, one cell up for R = 0, or the overflow seed

  // Symbol-granular barrel shift of Gamma up by R, one stage per bit of the shift amount.
  always_comb begin
    gamma_up = '0;
    for (int j = 0; j < NL; j++) begin
      if (CNT_W'(j) <= in.n_era) gamma_up[j] = in.gamma[j];
    end
    for (int b = 0; b < CNT_W; b++) begin
      if (in_iters[b]) begin
        for (int i = NL - 1; i >= 0; i--) begin
          if (i >= (1 << b)) gamma_up[i] = gamma_up[i-(1<<b)];
          else gamma_up[i] = '0;
        end
      end
    end
  end

  assign seed = {gamma_up, in.tsyn};

  always_comb begin
    if (in_ovf) seed_ld = OVF_SEED;
    else if (in_iters == '0) seed_ld = seed << SYM_W;
    else seed_ld = seed;
  end

  // The coefficient shifted out of cell 4t for R = 0 (Gamma_2t when e = n-k = 2t) waits in a
  // register above the array and enters cell 4t in the one iteration. It is zero otherwise,
  // and R = 0 runs with gamma = 1, so cell 4t adds it without a multiplier.
  sym_t top_q;
  sym_t top_ld;

  assign top_ld = (!in_ovf && in_iters == '0) ? seed[NC-1] : '0;

  // ---------------------------------------------------------------- first iteration (e = 0)
  // With e = 0 the seed is Q = S in cells 0..2t-1 and Gamma_0 = 1 in cell 2t+n-k, with
  // gamma = 1 and k = 0, so iteration 0 is
  //   delta_i(1) = seed_(i+1) + Q_0 * seed_i,  theta_i(1) = swap ? seed_(i+1) : seed_i,
  // swap = (Q_0 != 0). The products Q_0 * Q_i come from the second multiplier of cells
  // 0..2t-1, whose operands select the input while the solver is idle (from the state
  // register); the locator part needs none (its seed is 0 or 1). Stage: one variable
  // multiplier, a two-input XOR and the load multiplexers.
  logic [NL-1:0] loc_one;  // locator cell 2t+j holds the seed 1 (j = n-k)
  logic [NC-1:0][SYM_W-1:0] first_seed;
  logic [NC-1:0][SYM_W-1:0] first_delta;
  logic [NC-1:0][SYM_W-1:0] first_theta;
  logic [NC-1:0][SYM_W-1:0] f_prod;  // Q_0 * Q_i in cells 0..2t-1
  logic first_swap;

  assign first_swap = (in.tsyn[0] != '0);

  always_comb begin
    for (int j = 0; j < NL; j++) loc_one[j] = (CNT_W'(j) == in_nk);
    first_seed = '0;
    first_seed[NS-1:0] = in.tsyn;
    for (int j = 0; j < NL; j++) first_seed[LOC+j] = loc_one[j] ? sym_t'(1) : '0;
  end

  always_comb begin
    for (int i = 0; i < NC; i++) begin
      first_delta[i] = (i + 1 < NC) ? first_seed[i+1] : '0;
      if (i < NS) first_delta[i] = first_delta[i] ^ f_prod[i];
      else if (loc_one[i-LOC]) first_delta[i] = first_delta[i] ^ in.tsyn[0];
      first_theta[i] = first_seed[i];
      if (first_swap) first_theta[i] = (i + 1 < NC) ? first_seed[i+1] : '0;
    end
  end

  // ---------------------------------------------------------------- codeword attributes
  field_e fld_q;
  logic [CNT_W-1:0] nera_q;
  cw_ctx_t ctx_q;
  logic ovf_q;

  always_ff @(posedge clk) begin
    if (fire_in) begin
      ovf_q  <= in_ovf;
      fld_q  <= in_fld;
      nera_q <= in.n_era;
      ctx_q  <= in.ctx;
    end
  end

  // ---------------------------------------------------------------- state
  logic [CNT_W-1:0] left_q;  // iterations left
  logic [CNT_W-1:0] left_next;
  logic sure_q;  // the bank takes a result offered in this cycle
  logic res_offer;  // the last iteration runs: its values are the result
  logic bm_iter;
  logic bm_at_last;  // the next iteration is the last

  assign first_q    = (st == ST_IDLE);
  assign bm_at_last = (st == ST_BM) && (left_q == CNT_W'(1));
  // The last iteration waits for the promise, so its values never need to be held.
  assign bm_iter    = (st == ST_BM) && (!bm_at_last || sure_q);
  assign res_offer  = bm_at_last && sure_q;

  always_comb begin
    st_next = st;
    if (res_offer) st_next = ST_IDLE;
    if (fire_in) st_next = ST_BM;
  end

  always_comb begin
    left_next = left_q;
    if (bm_iter) left_next = left_q - CNT_W'(1);
    if (fire_in) left_next = in_left;
  end

  // A codeword is taken while idle, or in the cycle of a promised last iteration.
  assign in_ready_next = !rst && ((st_next == ST_IDLE) ||
                                  (res_sure && st_next == ST_BM && left_next == CNT_W'(1)));

  always_ff @(posedge clk) begin
    if (rst) begin
      st <= ST_IDLE;
      in_ready_q <= 1'b0;
      left_q <= '0;
      sure_q <= 1'b0;
    end else begin
      st <= st_next;
      in_ready_q <= in_ready_next;
      left_q <= left_next;
      sure_q <= res_sure;
    end
  end

  // ---------------------------------------------------------------- RiBM control
  // Error-part Berlekamp-Massey on the errata syndromes Q_0..Q_(R-1): k = r - 2L starts at 0.
  // In terms of the errata length L + e and the global step r + e this is the counter
  // (r + e) - 2(L + e), which starts at -e, swapping while it is at least -e.
  // An e = 0 codeword starts from the state after iteration 0 (r = 1).
  logic [NC-1:0][SYM_W-1:0] delta;
  logic [NC-1:0][SYM_W-1:0] delta_next;
  sym_t gamma_q;
  logic signed [K_W-1:0] k_q;
  logic signed [K_W-1:0] k_inc;
  logic [CNT_W-1:0] bm_len_q;  // L of the error part
  logic [CNT_W-1:0] errata_len_q;  // L + e, the BM length of the errata locator
  logic [CNT_W-1:0] r_q;  // iteration index
  logic swap;
  logic [CNT_W-1:0] bm_len_swap;

  assign swap = (delta[0] != '0) && !k_q[K_W-1];
  assign k_inc = k_q + K_ONE;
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
      if (in_first) begin
        k_q <= first_swap ? -K_ONE : K_ONE;
        bm_len_q <= CNT_W'(first_swap);
        r_q <= CNT_W'(1);
      end
    end else if (bm_iter) begin
      r_q <= r_q + CNT_W'(1);
      if (swap) begin
        k_q <= -k_inc;
        bm_len_q <= bm_len_swap;
      end else begin
        k_q <= k_inc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire_in) gamma_q <= (in_first && first_swap) ? in.tsyn[0] : sym_t'(1);
    else if (bm_iter && swap) gamma_q <= delta[0];
  end

  always_ff @(posedge clk) begin
    if (rst) errata_len_q <= '0;
    else if (fire_in) errata_len_q <= in_ovf ? '0 : (in_first ? CNT_W'(first_swap) : in.n_era);
    else if (bm_iter && swap) errata_len_q <= nera_q + bm_len_swap;
  end

  // ---------------------------------------------------------------- systolic array
  logic [NC-1:0][SYM_W-1:0] ld_delta;
  logic [NC-1:0][SYM_W-1:0] ld_theta;
  field_e pe_fld;

  assign ld_delta = in_first ? first_delta : seed_ld;
  assign ld_theta = in_first ? first_theta : seed_ld;
  assign pe_fld   = first_q ? in_fld : fld_q;

  always_ff @(posedge clk) begin
    if (fire_in) top_q <= top_ld;
    else if (bm_iter) top_q <= '0;
  end

  for (genvar c = 0; c < NC; c++) begin : g_cell
    sym_t delta_right;
    sym_t f_theta;
    sym_t cell_gamma;
    if (c + 1 < NC) begin : g_inner
      assign delta_right = delta[c+1];
      assign cell_gamma  = gamma_q;
    end else begin : g_last
      assign delta_right = top_q;
      assign cell_gamma  = sym_t'(1);
    end
    if (c < NS) begin : g_ev
      assign f_theta = in.tsyn[c];
    end else begin : g_loc
      assign f_theta = '0;
    end

    ers_kes_pe u_pe (
        .clk        (clk),
        .fld        (pe_fld),
        .load       (fire_in),
        .load_delta (ld_delta[c]),
        .load_theta (ld_theta[c]),
        .iter       (bm_iter),
        .swap       (swap),
        .gamma      (cell_gamma),
        .delta0     (delta[0]),
        .delta_right(delta_right),
        .first      (first_q),
        .f_delta0   (in.tsyn[0]),
        .f_theta    (f_theta),
        .f_prod     (f_prod[c]),
        .delta      (delta[c]),
        .delta_next (delta_next[c])
    );
  end

  // ---------------------------------------------------------------- result
  // The last iteration writes lambda_j = gamma * A_j + delta_0 * B_j with A_j = delta_(2t+1+j)
  // and B_j = theta_(2t+j), gamma != 0 (it starts at 1 and only takes a nonzero delta_0). The
  // nonzero flags of A (the locator cells' delta flags, registered with every write) and of B
  // (theta flags: theta takes delta_(i+1) on a swap, so its flags take the delta flags one cell
  // up) give those of lambda exactly wherever at most one term is nonzero. The predicted degree
  // is the leading one of (A or delta_0 != 0 and B), by OR trees; it is exact unless both terms
  // are nonzero there (hazard: the sum may cancel), which only happens when 2L = R before the
  // last iteration. Failure: the degree differs from the final errata length L+e (one-hot
  // test), or the final step counter is negative (2L+e > n-k). All of it comes from registers.
  logic [NL-1:1] lam_nz;  // delta of cells 2t+1..4t nonzero
  logic top_nz;  // the register above cell 4t nonzero
  logic [NL-1:0] th_nz;  // theta of cells 2t..4t nonzero
  logic [NL-1:0] a_nz;
  logic [NL-1:0] s_nz;
  logic [NL-1:0] tie;
  logic [NL-1:0] lead;
  logic [NL-1:0] len_keep_eq;  // index equal to L+e (no swap)
  logic [NL-1:0] len_swap_eq;  // index equal to e + r+1-L (swap)
  logic [CNT_W-1:0] len_swap;
  logic [CNT_W-1:0] deg_pred;
  logic d0_nz;
  logic kfail;

  // Coefficient indices that have bit b set (constant per bit).
  function automatic logic [NL-1:0] deg_bit_mask(input int b);
    logic [NL-1:0] m;
    for (int j = 0; j < NL; j++) m[j] = ((j >> b) & 1) == 1;
    return m;
  endfunction

  always_ff @(posedge clk) begin
    if (fire_in) begin
      for (int j = 0; j < NL; j++) begin
        if (j > 0) lam_nz[j] <= (ld_delta[LOC+j] != '0);
        th_nz[j] <= (ld_theta[LOC+j] != '0);
      end
      top_nz <= (top_ld != '0);
    end else if (bm_iter) begin
      for (int j = 1; j < NL; j++) lam_nz[j] <= (delta_next[LOC+j] != '0);
      top_nz <= 1'b0;
      if (swap) th_nz <= a_nz;
    end
  end

  assign d0_nz = (delta[0] != '0);
  assign a_nz = {top_nz, lam_nz};
  assign s_nz = a_nz | (th_nz & {NL{d0_nz}});
  assign tie = a_nz & th_nz & {NL{d0_nz}};
  assign len_swap = nera_q + bm_len_swap;

  always_comb begin
    for (int j = 0; j < NL; j++) begin
      lead[j] = ((s_nz >> j) == NL'(1));
      len_keep_eq[j] = (CNT_W'(j) == errata_len_q);
      len_swap_eq[j] = (CNT_W'(j) == len_swap);
    end
    for (int b = 0; b < CNT_W; b++) deg_pred[b] = |(lead & deg_bit_mask(b));
  end

  // A swap makes the final counter -k-1 < 0; otherwise it is k+1.
  assign kfail = swap || k_inc[K_W-1];

  assign out_hazard = |(lead & tie);
  assign out_len = swap ? len_swap : errata_len_q;
  assign out_kfail = kfail;

  // The result port: the values the last iteration writes and the predictions.
  always_comb begin
    out.valid    = res_offer;
    out.n_era    = nera_q;
    out.ctx      = ctx_q;
    out.lambda   = delta_next[LOC+NL-1:LOC];
    out.omega    = delta_next[NS-1:0];
    out.lam_deg  = deg_pred;
    out.fail     = kfail || !(|(lead & (swap ? len_swap_eq : len_keep_eq)));
    out.overflow = ovf_q;
  end
endmodule
