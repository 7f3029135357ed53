// ers_kes: key-equation solver of one codeword at a time: erasure-seeded RiBM systolic array of
// 3t+1 cells (t = T_MAX) that runs on the errata syndromes and delivers the error locator sigma.
// Input: Q = coefficients e..e+(n-k)-1 of Gamma(x)S(x) (cells 0..n-k-1) and a 1 at cell f+R
// (R = (n-k)-e iterations; f, where sigma's constant term lands, is one of a few fixed cells
// chosen from n-k+e at the load). After R iterations sigma is in cells f..f+t and the high-order
// errata evaluator in cells 0..f-1; the erasure locator Gamma is held and passed on unchanged.
// With e = 0 the first iteration runs in the load cycle on the input, with the multipliers of
// the idle array. The result is the value the last iteration writes: it goes straight to the
// bank's output register, with its degree and failure predicted from registered nonzero flags
// (exact unless both terms of the leading coefficient are nonzero: then hazard is set and the
// bank corrects them from its registered copy). The last iteration runs only in a cycle in
// which the bank has promised to take the result (res_sure, one cycle ahead).
// A skip token (a codeword decided by the rebuild unit) runs as an overflow codeword (no
// solver iterations: the seed alone, shifted once) and leaves with skip set and its context.
// Latency, in handshake (cycle 0) to the result offered: e = 0: n-k-1 cycles; e > 0:
// max(R, 1); overflow and skip: 1; plus any wait for the promise.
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
    // error locator, erasure locator and high-order evaluator, offered to the output register
           ers_loc_if.src                        out,
    // with out: degree and failure to be corrected by the bank (a tie at the predicted top),
    // the error-part BM length L and the step-counter failure (2L+e > n-k) they are tested with
    output logic                                 out_hazard,
    output logic            [ers_pkg::CNT_W-1:0] out_len,
    output logic                                 out_kfail
);
  import ers_pkg::*;

  // Readout positions of sigma's constant term: f_k = min(t + 2^(k+1) - 2, 2t). A codeword
  // takes the lowest f_k at or above floor((n-k+e)/2); that one is also at most 3t-R (the seed
  // at f_k+R fits the array), see the solver's chapter of the specification.
  function automatic int n_pos(input int t);
    int n;
    n = 1;
    for (int k = 1; k < 30; k++) if (t + (1 << k) - 2 < 2 * t) n = k + 1;
    return n;
  endfunction

  function automatic int pos(input int t, input int k);
    return (t + (1 << (k + 1)) - 2 < 2 * t) ? t + (1 << (k + 1)) - 2 : 2 * t;
  endfunction

  localparam int NS = 2 * T_MAX;  // errata syndromes and evaluator coefficients
  localparam int NG = 2 * T_MAX + 1;  // erasure locator coefficients
  localparam int NSG = T_MAX + 1;  // error locator coefficients
  localparam int NC = 3 * T_MAX + 1;  // array cells 0..3t
  localparam int FLO = T_MAX;  // lowest readout position: flags are kept for cells FLO..3t
  localparam int NP = n_pos(T_MAX);  // readout positions
  localparam int POS_W = $clog2(NC + 1);  // cell index
  localparam int K_W = CNT_W + 1;  // signed step counter k = r - 2L of the error part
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
  if (pos(T_MAX, NP - 1) != 2 * T_MAX) begin : g_bad_pos
    $fatal(1, "ers_kes: the highest readout position must be 2*T_MAX");
  end

  typedef enum logic {
    ST_IDLE = 1'b0,  // waiting for a codeword
    ST_BM   = 1'b1   // RiBM iterations; the last one is the result
  } state_e;

  // ---------------------------------------------------------------- input decode
  logic [CNT_W-1:0] in_nk;
  field_e in_fld;
  logic in_ovf;
  logic in_pass;  // overflow or skip token: no solver run, the seed alone shifted once
  logic in_first;  // no erasure: the first iteration runs in the load cycle
  logic [CNT_W-1:0] in_iters;
  logic [CNT_W-1:0] in_shift;  // iterations that move the seed: R, zero for overflow and skip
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
  assign in_pass = in_ovf || in.skip;
  assign in_iters = in_nk - in.n_era;
  assign in_shift = in_pass ? '0 : in_iters;
  // The first iteration in the load cycle needs the multipliers, free only while idle; n-k of
  // at least 2 leaves at least one iteration after it.
  assign in_first = !in.overflow && !in.skip && (in.n_era == '0) && (in_nk > CNT_W'(1)) && first_q;
  // Iterations after the load: at least one, the result being the last iteration's value
  // (R = 0, overflow and skip codewords load their seed one cell up and shift it down once).
  always_comb begin
    if (in_pass) in_left = CNT_W'(1);
    else if (in_first) in_left = in_nk - CNT_W'(1);
    else if (in_iters == '0) in_left = CNT_W'(1);
    else in_left = in_iters;
  end
  assign fire_in  = in.valid && in_ready_q;
  assign in.ready = in_ready_q;

  // ---------------------------------------------------------------- readout position
  // The evaluator part of a correctable codeword ends below cell e+v <= floor((n-k+e)/2), and
  // sigma (v <= (n-k-e)/2 coefficients above its constant term) must start above it; the seed
  // at f+R must fit cell 3t. Overflow and skip codewords use the lowest position.
  logic [CNT_W:0] in_low;  // floor((n-k+e)/2)
  logic [NP-1:0] in_ge;  // in_low <= f_k
  logic [NP-1:0] in_fsel;  // one-hot position of the codeword
  logic [POS_W-1:0] in_f;
  logic [POS_W-1:0] in_c;  // seed cell f+R
  logic [NC-1:0] c_one;  // one-hot seed cell

  assign in_low = ({1'b0, in_nk} + {1'b0, in.n_era}) >> 1;

  always_comb begin
    for (int k = 0; k < NP; k++) in_ge[k] = (in_low <= (CNT_W + 1)'(pos(T_MAX, k)));
    in_fsel[0] = in_ge[0];
    for (int k = 1; k < NP; k++) in_fsel[k] = in_ge[k] && !in_ge[k-1];
    if (in_pass) in_fsel = NP'(1);
    in_f = '0;
    for (int k = 0; k < NP; k++) in_f = in_f | (in_fsel[k] ? POS_W'(pos(T_MAX, k)) : '0);
    in_c = in_f + POS_W'(in_shift);
    for (int i = 0; i < NC; i++) c_one[i] = (in_c == POS_W'(i));
  end

  // ---------------------------------------------------------------- array initialization
  // Cells 0..n-k-1: Q (zero at and above n-k by the interface); a 1 at cell f+R (at or above
  // n-k, so the parts never overlap); zero elsewhere. Overflow and skip: the 1 alone. The array
  // is linear in its seed: Q's part ends as the evaluator, the 1's part as sigma.
  logic [NC-1:0][SYM_W-1:0] seed;
  logic [NC-1:0][SYM_W-1:0] seed_ld;  // seed, one cell up for R = 0, overflow and skip

  always_comb begin
    for (int i = 0; i < NC; i++) seed[i] = c_one[i] ? sym_t'(1) : '0;
    for (int i = 0; i < NS; i++) if (!in_pass) seed[i] = seed[i] | in.tsyn[i];
  end

  // R = 0: one iteration with delta_0 = 0 and gamma = 1 shifts the seed back down. Cell 3t is
  // zero in the seed (f+1 <= 2t+1 <= 3t), so nothing is lost.
  assign seed_ld = (in_shift == '0) ? (seed << SYM_W) : seed;

  // ---------------------------------------------------------------- first iteration (e = 0)
  // With e = 0 the seed is Q = S in cells 0..n-k-1 and the 1 in cell t+n-k, with gamma = 1 and
  // k = 0, so iteration 0 is
  //   delta_i(1) = seed_(i+1) + Q_0 * seed_i,  theta_i(1) = swap ? seed_(i+1) : seed_i,
  // swap = (Q_0 != 0). The products Q_0 * Q_i come from the second multiplier of cells
  // 0..2t-1, whose operands select the input while the solver is idle (from the state
  // register); Q_0 * 1 at the seed cell needs none. Stage: one variable multiplier, a
  // three-input XOR and the load multiplexers.
  logic [NC-1:0][SYM_W-1:0] seed_above;  // seed_(i+1) at cell i, zero at cell 3t
  logic [NC-1:0][SYM_W-1:0] first_delta;
  logic [NC-1:0][SYM_W-1:0] first_theta;
  logic [NC-1:0][SYM_W-1:0] f_prod;  // Q_0 * Q_i in cells 0..2t-1, zero above
  logic first_swap;

  assign first_swap = (in.tsyn[0] != '0);
  assign seed_above = seed >> SYM_W;

  always_comb begin
    for (int i = 0; i < NC; i++) begin
      first_delta[i] = seed_above[i] ^ f_prod[i];
      if (c_one[i]) first_delta[i] = first_delta[i] ^ in.tsyn[0];
      first_theta[i] = seed[i];
      if (first_swap) first_theta[i] = seed_above[i];
    end
  end

  // ---------------------------------------------------------------- codeword attributes
  // The erasure locator is held with the codeword and leaves with its result, unchanged.
  field_e fld_q;
  logic [CNT_W-1:0] nera_q;
  cw_ctx_t ctx_q;
  logic ovf_q;
  logic skip_q;
  logic [NG-1:0][SYM_W-1:0] eloc_q;
  logic [NP-1:0] fsel_q;  // one-hot readout position
  logic [NS-1:0] om_mask_q;  // evaluator cells below the readout position

  always_ff @(posedge clk) begin
    if (fire_in) begin
      ovf_q  <= in_ovf;
      skip_q <= in.skip;
      fld_q  <= in_fld;
      nera_q <= in.n_era;
      ctx_q  <= in.ctx;
      eloc_q <= in.gamma;
      fsel_q <= in_fsel;
      for (int j = 0; j < NS; j++) om_mask_q[j] <= (POS_W'(j) < in_f);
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
  // Berlekamp-Massey of the error part on the errata syndromes Q_0..Q_(R-1): k = r - 2L starts
  // at 0 (for the errata length L + e and the global step r + e this is the counter
  // (r + e) - 2(L + e), which starts at -e). An e = 0 codeword starts from the state after
  // iteration 0 (r = 1). gamma_q is the RiBM's gamma (the last nonzero discrepancy), not the
  // erasure locator.
  logic [NC-1:0][SYM_W-1:0] delta;
  logic [NC-1:0][SYM_W-1:0] delta_next;
  sym_t gamma_q;
  logic signed [K_W-1:0] k_q;
  logic signed [K_W-1:0] k_inc;
  logic [CNT_W-1:0] bm_len_q;  // L of the error part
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

  // ---------------------------------------------------------------- systolic array
  logic [NC-1:0][SYM_W-1:0] ld_delta;
  logic [NC-1:0][SYM_W-1:0] ld_theta;
  field_e pe_fld;

  assign ld_delta = in_first ? first_delta : seed_ld;
  assign ld_theta = in_first ? first_theta : seed_ld;
  assign pe_fld   = first_q ? in_fld : fld_q;

  // The last cell's right-hand neighbour is zero, so its gamma product is folded away.
  for (genvar c = 0; c < NC; c++) begin : g_cell
    sym_t delta_right;
    sym_t f_theta;
    if (c + 1 < NC) begin : g_inner
      assign delta_right = delta[c+1];
    end else begin : g_last
      assign delta_right = '0;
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
        .gamma      (gamma_q),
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
  // The last iteration writes sigma_j = gamma * A_j + delta_0 * B_j with A_j = delta_(f+1+j)
  // and B_j = theta_(f+j), gamma != 0 (it starts at 1 and only takes a nonzero delta_0). The
  // nonzero flags of the delta of cells t+1..3t (registered with every write) and of the theta
  // of cells t..3t (theta takes delta_(i+1) on a swap, so its flags take the delta flags one
  // cell up), selected by the registered one-hot position, give those of sigma exactly wherever
  // at most one term is nonzero. The predicted degree is the leading one of (A or delta_0 != 0
  // and B), by OR trees; it is exact unless both terms are nonzero there (hazard: the sum may
  // cancel), which only happens when 2L = R before the last iteration. Failure: the degree
  // differs from the final L (one-hot test), or the final step counter is negative
  // (2L+e > n-k). All of it comes from registers.
  logic [NC-1:FLO+1] dl_q;  // delta of cells t+1..3t nonzero
  logic [NC:FLO+1] dl_nz;  // the same, with cell 3t+1 (outside the array) zero
  logic [NC-1:FLO] th_nz;  // theta of cells t..3t nonzero
  logic [NSG-1:0] a_nz;
  logic [NSG-1:0] b_nz;
  logic [NSG-1:0] s_nz;
  logic [NSG-1:0] tie;
  logic [NSG-1:0] lead;
  logic [NSG-1:0] len_keep_eq;  // index equal to L (no swap)
  logic [NSG-1:0] len_swap_eq;  // index equal to r+1-L (swap)
  logic [CNT_W-1:0] deg_pred;
  logic [NSG-1:0][SYM_W-1:0] sig_next;
  logic [NS-1:0][SYM_W-1:0] om_next;
  logic d0_nz;
  logic kfail;

  // Coefficient indices that have bit b set (constant per bit).
  function automatic logic [NSG-1:0] deg_bit_mask(input int b);
    logic [NSG-1:0] m;
    for (int j = 0; j < NSG; j++) m[j] = ((j >> b) & 1) == 1;
    return m;
  endfunction

  assign dl_nz = {1'b0, dl_q};

  always_ff @(posedge clk) begin
    if (fire_in) begin
      for (int i = FLO + 1; i < NC; i++) dl_q[i] <= (ld_delta[i] != '0);
      for (int i = FLO; i < NC; i++) th_nz[i] <= (ld_theta[i] != '0);
    end else if (bm_iter) begin
      for (int i = FLO + 1; i < NC; i++) dl_q[i] <= (delta_next[i] != '0);
      if (swap) th_nz <= dl_nz[NC:FLO+1];
    end
  end

  // Window of the registered flags and of the last iteration's values at the codeword's
  // position (one-hot AND-OR; cells above 3t read zero).
  always_comb begin
    a_nz = '0;
    b_nz = '0;
    sig_next = '0;
    for (int k = 0; k < NP; k++) begin
      for (int j = 0; j < NSG; j++) begin
        if (pos(T_MAX, k) + j + 1 <= NC) begin
          a_nz[j] = a_nz[j] | (fsel_q[k] & dl_nz[pos(T_MAX, k)+j+1]);
        end
        if (pos(T_MAX, k) + j < NC) begin
          b_nz[j] = b_nz[j] | (fsel_q[k] & th_nz[pos(T_MAX, k)+j]);
          sig_next[j] = sig_next[j] | (fsel_q[k] ? delta_next[pos(T_MAX, k)+j] : '0);
        end
      end
    end
    for (int j = 0; j < NS; j++) om_next[j] = om_mask_q[j] ? delta_next[j] : '0;
  end

  assign d0_nz = (delta[0] != '0);
  assign s_nz  = a_nz | (b_nz & {NSG{d0_nz}});
  assign tie   = a_nz & b_nz & {NSG{d0_nz}};

  always_comb begin
    for (int j = 0; j < NSG; j++) begin
      lead[j] = ((s_nz >> j) == NSG'(1));
      len_keep_eq[j] = (CNT_W'(j) == bm_len_q);
      len_swap_eq[j] = (CNT_W'(j) == bm_len_swap);
    end
    for (int b = 0; b < CNT_W; b++) deg_pred[b] = |(lead & deg_bit_mask(b));
  end

  // A swap makes the final counter -k-1 < 0; otherwise it is k+1.
  assign kfail = swap || k_inc[K_W-1];

  assign out_hazard = |(lead & tie);
  assign out_len = swap ? bm_len_swap : bm_len_q;
  assign out_kfail = kfail;

  // The result port: the values the last iteration writes and the predictions.
  always_comb begin
    out.valid    = res_offer;
    out.n_era    = nera_q;
    out.ctx      = ctx_q;
    out.sigma    = sig_next;
    out.gamma    = eloc_q;
    out.omega    = om_next;
    out.sig_deg  = deg_pred;
    out.fail     = kfail || !(|(lead & (swap ? len_swap_eq : len_keep_eq)));
    out.overflow = ovf_q;
    out.skip     = skip_q;
  end
endmodule
