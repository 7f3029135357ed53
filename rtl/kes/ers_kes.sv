// ers_kes: key-equation solver of one codeword at a time: erasure-seeded RiBM systolic array of
// 4t+1 cells (t = T_MAX): the 3t+1 cells of the RiBM and t more on the evaluator side, because
// the errata evaluator of a codeword with erasures has up to 2t coefficients.
// Input: Q = coefficients e..e+(n-k)-1 of Gamma(x)S(x) (cells 0..2t-1) and Gamma (cells
// 2t+R..2t+n-k, R = (n-k)-e). R iterations; the errata locator lands in cells 2t..4t and the
// high-order errata evaluator in cells 0..2t-1, for every e. With e = 0 the first iteration
// runs in the load cycle on the input, with the multipliers of the idle array.
// Latency, in handshake (cycle 0) to the result offered on out: e = 0: n-k cycles (R-1
// iterations after the load cycle, then the result cycle); e > 0: R+1; overflow: 1. The
// bank's output register takes the result at the end of the first cycle it is offered and its
// turn has come, so out.valid of the bank follows one cycle later.
// Handshakes: in valid/ready, one codeword per transfer; in.ready is a register and
// in_ready_next its next value: high when the solver is idle, and while it offers a result that
// the bank has promised (res_sure, one cycle ahead) to take in that cycle, so a new codeword
// loads in the cycle its predecessor's result leaves. out is a result port for the bank's output register:
// valid is decoded from the state register, the payload comes from the array and the
// registered flags; all of it holds while valid and not ready.
module ers_kes #(
    parameter int T_MAX = 16,
    parameter int N_PROFILES = 8
) (
    input  logic            clk,
    input  logic            rst,
    // errata syndromes, erasure locator and erasure count of one codeword
           ers_kes_if.dst   in,
    // profile table: n-k and field of the codeword's profile
           ers_prof_if.user prof,
    // the bank takes a result offered in the next cycle in that cycle (no wait possible)
    input  logic            res_sure,
    // value in.ready takes in the next cycle (the bank registers its own copy)
    output logic            in_ready_next,
    // errata locator and high-order evaluator, offered to the bank's output register
           ers_loc_if.src   out
);
  import ers_pkg::*;

  localparam int NS = 2 * T_MAX;  // syndromes and evaluator coefficients, cells 0..2t-1
  localparam int NL = 2 * T_MAX + 1;  // locator coefficients
  localparam int LOC = 2 * T_MAX;  // cell of the final locator's constant term
  localparam int NC = LOC + NL;  // array cells 0..4t
  localparam int K_W = CNT_W + 1;  // signed step counter k = r - 2L of the error part
  localparam logic [NL-1:0][SYM_W-1:0] UNIT_LAMBDA = (NL * SYM_W)'(1);  // lambda = 1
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

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,  // waiting for a codeword
    ST_BM   = 2'd1,  // RiBM iterations
    ST_RES  = 2'd2,  // array final, result offered
    ST_OVF  = 2'd3   // erasure overflow: uncorrectable result offered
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

  assign in_nk = prof.nk[in.ctx.prof];
  assign in_fld = prof.cfg[in.ctx.prof].field;
  // More erasures than n-k are an overflow even if the flag were missing.
  assign in_ovf = in.overflow || (in.n_era > in_nk);
  assign in_iters = in_nk - in.n_era;
  assign in_first = !in.overflow && (in.n_era == '0) && (in_nk != '0);
  assign in_left = in_first ? in_nk - CNT_W'(1) : in_iters;
  assign fire_in = in.valid && in_ready_q;
  assign in.ready = in_ready_q;

  // ---------------------------------------------------------------- array initialization
  // Cells 0..2t-1: Q; cells 2t+R..2t+n-k: Gamma_0..Gamma_e (locator and scratch seed); zero
  // elsewhere in the locator part. Q is zero at and above n-k (the interface), so the parts
  // never overlap and the evaluator cells only ever see Gamma*S.
  logic [NL-1:0][SYM_W-1:0] gamma_up;
  logic [NC-1:0][SYM_W-1:0] seed;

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
  logic first_q;  // in.ready (a register): the array does not iterate, the multipliers take the input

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

  always_ff @(posedge clk) begin
    if (fire_in) begin
      fld_q  <= in_fld;
      nera_q <= in.n_era;
      ctx_q  <= in.ctx;
    end
  end

  // ---------------------------------------------------------------- state
  logic [CNT_W-1:0] left_q;  // iterations left
  logic res_offer;  // result on out (decoded from the state register)
  logic res_take;  // the bank's output register takes it in this cycle
  logic bm_iter;
  logic bm_last;

  assign first_q   = in_ready_q;
  assign bm_iter   = (st == ST_BM);
  assign bm_last   = bm_iter && (left_q == CNT_W'(1));
  assign res_offer = (st == ST_RES) || (st == ST_OVF);
  assign res_take  = res_offer && out.ready;

  // A codeword is taken while idle, or while a result is offered that leaves in this cycle
  // (in.ready is only high then if the bank promised it).
  always_comb begin
    st_next = st;
    unique case (st)
      ST_IDLE: ;
      ST_BM:   if (bm_last) st_next = ST_RES;
      ST_RES:  if (res_take) st_next = ST_IDLE;
      ST_OVF:  if (res_take) st_next = ST_IDLE;
      default: st_next = ST_IDLE;
    endcase
    if (fire_in) begin
      if (in_ovf) st_next = ST_OVF;
      else if (in_left != '0) st_next = ST_BM;
      else st_next = ST_RES;
    end
  end

  assign in_ready_next = !rst && ((st_next == ST_IDLE) ||
                                  (res_sure && (st_next == ST_RES || st_next == ST_OVF)));

  always_ff @(posedge clk) begin
    if (rst) begin
      st <= ST_IDLE;
      in_ready_q <= 1'b0;
    end else begin
      st <= st_next;
      in_ready_q <= in_ready_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) left_q <= '0;
    else if (fire_in) left_q <= in_left;
    else if (bm_iter) left_q <= left_q - CNT_W'(1);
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
    else if (fire_in) errata_len_q <= in_first ? CNT_W'(first_swap) : in.n_era;
    else if (bm_iter && swap) errata_len_q <= nera_q + bm_len_swap;
  end

  // ---------------------------------------------------------------- systolic array
  logic [NC-1:0][SYM_W-1:0] ld_delta;
  logic [NC-1:0][SYM_W-1:0] ld_theta;
  field_e pe_fld;

  assign ld_delta = in_first ? first_delta : seed;
  assign ld_theta = in_first ? first_theta : seed;
  assign pe_fld   = first_q ? in_fld : fld_q;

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
  // Degree of the final locator (cells 2t..4t) and the degree failure test: deg != L + e, or
  // 2(L + e) - e = 2L + e > n-k. The nonzero flags of the locator cells are registered with
  // the load (from the load values, which need no multiplier in the locator part) and with
  // every iteration (from the values it writes), so the tests start from flops. The degree is
  // a leading-one detector in OR trees (coefficient j leads when it is nonzero and every
  // coefficient above it is zero; each degree bit ORs the leading flags that have it); the
  // test deg == L + e checks the flag at L + e and no flag above it, without the degree.
  // A Berlekamp-Massey locator has no coefficient above its length; the second check only
  // guards that.
  logic [NL-1:0] lam_nz;
  logic [NL-1:0] lam_lead;
  logic [NL-1:0] len_eq;  // coefficient index equal to L + e
  logic [NL-1:0] len_gt;  // coefficient index above L + e
  logic [CNT_W-1:0] lam_deg_c;
  logic deg_at_len;  // coefficient L + e nonzero
  logic deg_above_len;  // a nonzero coefficient above L + e
  logic fail_c;

  // Coefficient indices that have bit b set (constant per bit).
  function automatic logic [NL-1:0] deg_bit_mask(input int b);
    logic [NL-1:0] m;
    for (int j = 0; j < NL; j++) m[j] = ((j >> b) & 1) == 1;
    return m;
  endfunction

  always_ff @(posedge clk) begin
    if (fire_in) begin
      for (int j = 0; j < NL; j++) lam_nz[j] <= (ld_delta[LOC+j] != '0);
    end else if (bm_iter) begin
      for (int j = 0; j < NL; j++) lam_nz[j] <= (delta_next[LOC+j] != '0);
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

  // After the iterations k = R - 2L, so 2L + e > n-k is the sign of k.
  assign fail_c = !deg_at_len || deg_above_len || k_q[K_W-1];

  // The result port: constants for an overflow codeword, else the array and the flags.
  always_comb begin
    out.valid    = res_offer;
    out.n_era    = nera_q;
    out.ctx      = ctx_q;
    out.lambda   = delta[LOC+NL-1:LOC];
    out.omega    = delta[NS-1:0];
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
