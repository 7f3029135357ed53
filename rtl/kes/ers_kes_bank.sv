// ers_kes_bank: N_SOLVERS key-equation solvers (ers_kes, 3t+1-cell RiBM arrays) used in strict
// rotation, and the output register they share: error locator, erasure locator, evaluator.
// Codeword c goes to solver c mod N_SOLVERS and its result is taken from the same solver in the
// same turn, so results leave in arrival order whatever each codeword's n-k or e. Two one-hot
// rotation pointers: dispatch advances on every in transfer, collect on every result moved
// into the output register. The bank promises a solver one cycle ahead that its result will be
// taken (res_sure: it is then the collect solver and the output register is then empty); the
// solver runs its last iteration only then, straight into the output register. A result with
// a hazard (tie at the predicted error locator top) stays hidden one cycle while its degree and
// failure are recomputed from the registered error locator. Each solver holds its codeword's
// erasure locator, which leaves with the result. A skip token takes its turn in the rotation
// like an overflow codeword and leaves with skip set.
// Latency: in handshake to out.valid, R = (n-k)-e: e = 0: n-k; e > 0: max(R, 1)+1; overflow
// and skip: 2; one cycle more with a hazard; plus any wait for the output register.
// Initiation interval: a solver takes its next codeword in the cycle of its last iteration.
// Handshakes: valid/ready. in.ready is a register: the next value of the dispatch solver's
// in.ready. out.valid and the payload are registers; out.ready reaches the output register's
// enable and, through the promise, the solvers' next-state logic only.
module ers_kes_bank #(
    parameter int T_MAX = 16,
    parameter int N_SOLVERS = 2,
    parameter int N_PROFILES = 8
) (
    input logic            clk,
    input logic            rst,
    // modified syndromes and erasure locator from the erasure unit
          ers_kes_if.dst   in,
    // profile table
          ers_prof_if.user prof,
    // error locator, erasure locator and evaluator to the Chien search
          ers_loc_if.src   out
);
  import ers_pkg::*;

  localparam int NS = 2 * T_MAX;  // evaluator coefficients
  localparam int NG = 2 * T_MAX + 1;  // erasure locator coefficients
  localparam int NSG = T_MAX + 1;  // error locator coefficients

  if (T_MAX < 1) begin : g_bad_t_max
    $fatal(1, "ers_kes_bank: T_MAX must be at least 1");
  end
  if (N_SOLVERS < 1) begin : g_bad_solvers
    $fatal(1, "ers_kes_bank: N_SOLVERS must be at least 1");
  end

  // ---------------------------------------------------------------- rotation pointers
  logic [N_SOLVERS-1:0] disp_sel;  // solver that takes the next codeword (one-hot)
  logic [N_SOLVERS-1:0] disp_next;
  logic [N_SOLVERS-1:0] coll_sel;  // solver whose result is taken next (one-hot)
  logic [N_SOLVERS-1:0] disp_rot;  // pointers moved on by one solver
  logic [N_SOLVERS-1:0] coll_rot;
  logic fire_in;
  logic res_take;  // the collect solver's result moves into the output register
  logic out_free;
  logic in_ready_q;
  logic out_valid_q;  // the output register holds a result (shown or pending)
  logic vis_q;  // out.valid: the result is shown
  logic pend_q;  // the result's degree and failure are being corrected

  assign fire_in  = in.valid && in_ready_q;
  assign out_free = !out_valid_q || (vis_q && out.ready);

  if (N_SOLVERS == 1) begin : g_one
    assign disp_rot = disp_sel;
    assign coll_rot = coll_sel;
  end else begin : g_rot
    assign disp_rot = {disp_sel[N_SOLVERS-2:0], disp_sel[N_SOLVERS-1]};
    assign coll_rot = {coll_sel[N_SOLVERS-2:0], coll_sel[N_SOLVERS-1]};
  end

  assign disp_next = fire_in ? disp_rot : disp_sel;

  always_ff @(posedge clk) begin
    if (rst) begin
      disp_sel <= N_SOLVERS'(1);
      coll_sel <= N_SOLVERS'(1);
    end else begin
      disp_sel <= disp_next;
      if (res_take) coll_sel <= coll_rot;
    end
  end

  // ---------------------------------------------------------------- solvers
  ers_kes_if #(
      .T_MAX(T_MAX)
  ) sin[N_SOLVERS] (
      .clk(clk),
      .rst(rst)
  );
  ers_loc_if #(
      .T_MAX(T_MAX)
  ) sout[N_SOLVERS] (
      .clk(clk),
      .rst(rst)
  );

  logic [N_SOLVERS-1:0] sin_ready;
  logic [N_SOLVERS-1:0] sin_ready_next;
  logic [N_SOLVERS-1:0] res_sure;  // the solver's result, offered next cycle, is taken then
  logic [N_SOLVERS-1:0] coll_next;
  logic out_valid_next;
  logic [N_SOLVERS-1:0] sout_valid;
  logic [N_SOLVERS-1:0] sout_ready;
  logic [N_SOLVERS-1:0][NSG-1:0][SYM_W-1:0] sout_sigma;
  logic [N_SOLVERS-1:0][NG-1:0][SYM_W-1:0] sout_gamma;
  logic [N_SOLVERS-1:0][NS-1:0][SYM_W-1:0] sout_omega;
  logic [N_SOLVERS-1:0][CNT_W-1:0] sout_deg;
  logic [N_SOLVERS-1:0][CNT_W-1:0] sout_nera;
  logic [N_SOLVERS-1:0] sout_fail;
  logic [N_SOLVERS-1:0] sout_ovf;
  logic [N_SOLVERS-1:0] sout_skip;
  cw_ctx_t [N_SOLVERS-1:0] sout_ctx;
  logic [N_SOLVERS-1:0] sout_hazard;
  logic [N_SOLVERS-1:0][CNT_W-1:0] sout_len;
  logic [N_SOLVERS-1:0] sout_kfail;

  for (genvar g = 0; g < N_SOLVERS; g++) begin : g_solver
    // The payload goes to every solver; only the dispatch solver sees valid.
    assign sin[g].valid = in.valid && disp_sel[g];
    assign sin[g].tsyn = in.tsyn;
    assign sin[g].gamma = in.gamma;
    assign sin[g].n_era = in.n_era;
    assign sin[g].overflow = in.overflow;
    assign sin[g].skip = in.skip;
    assign sin[g].ctx = in.ctx;
    assign sin_ready[g] = sin[g].ready;

    ers_kes #(
        .T_MAX     (T_MAX),
        .N_PROFILES(N_PROFILES)
    ) u_kes (
        .clk          (clk),
        .rst          (rst),
        .in           (sin[g]),
        .prof         (prof),
        .res_sure     (res_sure[g]),
        .in_ready_next(sin_ready_next[g]),
        .out          (sout[g]),
        .out_hazard   (sout_hazard[g]),
        .out_len      (sout_len[g]),
        .out_kfail    (sout_kfail[g])
    );

    // Only the collect solver's result is taken, and only into a free output register.
    assign sout_ready[g] = coll_sel[g] && out_free;
    assign sout[g].ready = sout_ready[g];
    assign sout_valid[g] = sout[g].valid;
    assign sout_sigma[g] = sout[g].sigma;
    assign sout_gamma[g] = sout[g].gamma;
    assign sout_omega[g] = sout[g].omega;
    assign sout_deg[g]   = sout[g].sig_deg;
    assign sout_nera[g]  = sout[g].n_era;
    assign sout_fail[g]  = sout[g].fail;
    assign sout_ovf[g]   = sout[g].overflow;
    assign sout_skip[g]  = sout[g].skip;
    assign sout_ctx[g]   = sout[g].ctx;
  end

  // A result offered in the next cycle is taken in that cycle for sure when its solver is then
  // the collect solver and the output register is then empty. Next-state logic only: out.ready
  // reaches the solvers' in.ready registers, never in.ready within the cycle.
  assign coll_next = res_take ? coll_rot : coll_sel;
  assign out_valid_next = res_take || (out_valid_q && !(vis_q && out.ready));
  assign res_sure = out_valid_next ? '0 : coll_next;

  // in.ready follows the dispatch solver's in.ready one for one (both registers take the same
  // next value), without a multiplexer behind the flop.
  always_ff @(posedge clk) begin
    if (rst) in_ready_q <= 1'b0;
    else in_ready_q <= |(disp_next & sin_ready_next);
  end

  assign in.ready = in_ready_q;

  // The solvers' own in.ready registers are read by the bound checker only, which asserts that
  // in.ready equals the dispatch solver's.
  logic unused_sin_ready;
  assign unused_sin_ready = ^sin_ready;

  // ---------------------------------------------------------------- output register
  // AND-OR multiplexer by the one-hot collect pointer in front of the register.
  logic [NSG-1:0][SYM_W-1:0] res_sigma;
  logic [NG-1:0][SYM_W-1:0] res_gamma;
  logic [NS-1:0][SYM_W-1:0] res_omega;
  logic [CNT_W-1:0] res_deg;
  logic [CNT_W-1:0] res_nera;
  logic res_fail;
  logic res_ovf;
  logic res_skip;
  cw_ctx_t res_ctx;
  logic res_hazard;
  logic [CNT_W-1:0] res_len;
  logic res_kfail;

  assign res_take = out_free && |(coll_sel & sout_valid);

  always_comb begin
    res_sigma = '0;
    res_gamma = '0;
    res_omega = '0;
    res_deg = '0;
    res_nera = '0;
    res_fail = 1'b0;
    res_ovf = 1'b0;
    res_skip = 1'b0;
    res_ctx = '0;
    res_hazard = 1'b0;
    res_len = '0;
    res_kfail = 1'b0;
    for (int g = 0; g < N_SOLVERS; g++) begin
      if (coll_sel[g]) begin
        res_hazard = res_hazard | sout_hazard[g];
        res_len = res_len | sout_len[g];
        res_kfail = res_kfail | sout_kfail[g];
        res_sigma = res_sigma | sout_sigma[g];
        res_gamma = res_gamma | sout_gamma[g];
        res_omega = res_omega | sout_omega[g];
        res_deg = res_deg | sout_deg[g];
        res_nera = res_nera | sout_nera[g];
        res_fail = res_fail | sout_fail[g];
        res_ovf = res_ovf | sout_ovf[g];
        res_skip = res_skip | sout_skip[g];
        res_ctx = res_ctx | sout_ctx[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
      vis_q <= 1'b0;
      pend_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_next;
      if (res_take) begin
        vis_q  <= !res_hazard;
        pend_q <= res_hazard;
      end else if (pend_q) begin
        vis_q  <= 1'b1;
        pend_q <= 1'b0;
      end else if (out.ready) begin
        vis_q <= 1'b0;
      end
    end
  end

  logic [NSG-1:0][SYM_W-1:0] out_sigma_q;
  logic [NG-1:0][SYM_W-1:0] out_gamma_q;
  logic [NS-1:0][SYM_W-1:0] out_omega_q;
  logic [CNT_W-1:0] out_deg_q;
  logic [CNT_W-1:0] out_nera_q;
  logic out_fail_q;
  logic out_ovf_q;
  logic out_skip_q;
  cw_ctx_t out_ctx_q;
  logic [CNT_W-1:0] pend_len_q;
  logic pend_kfail_q;

  // Correction of a pending result from the registered error locator: its exact degree (leading one
  // of the coefficient flags) and failure test. Registers, OR trees and one-hot tests only.
  logic [NSG-1:0] fix_nz;
  logic [NSG-1:0] fix_lead;
  logic [NSG-1:0] fix_len_eq;
  logic [CNT_W-1:0] fix_deg;
  logic fix_fail;

  function automatic logic [NSG-1:0] deg_bit_mask(input int b);
    logic [NSG-1:0] m;
    for (int j = 0; j < NSG; j++) m[j] = ((j >> b) & 1) == 1;
    return m;
  endfunction

  always_comb begin
    for (int j = 0; j < NSG; j++) fix_nz[j] = (out_sigma_q[j] != '0);
    for (int j = 0; j < NSG; j++) begin
      fix_lead[j]   = ((fix_nz >> j) == NSG'(1));
      fix_len_eq[j] = (CNT_W'(j) == pend_len_q);
    end
    for (int b = 0; b < CNT_W; b++) fix_deg[b] = |(fix_lead & deg_bit_mask(b));
    fix_fail = pend_kfail_q || !(|(fix_lead & fix_len_eq));
  end

  always_ff @(posedge clk) begin
    if (res_take) begin
      pend_len_q   <= res_len;
      pend_kfail_q <= res_kfail;
    end
    if (pend_q) begin
      out_deg_q  <= fix_deg;
      out_fail_q <= fix_fail;
    end
    if (res_take) begin
      out_sigma_q <= res_sigma;
      out_gamma_q <= res_gamma;
      out_omega_q <= res_omega;
      out_deg_q   <= res_deg;
      out_nera_q  <= res_nera;
      out_fail_q  <= res_fail;
      out_ovf_q   <= res_ovf;
      out_skip_q  <= res_skip;
      out_ctx_q   <= res_ctx;
    end
  end

  assign out.valid = vis_q;
  assign out.sigma = out_sigma_q;
  assign out.gamma = out_gamma_q;
  assign out.omega = out_omega_q;
  assign out.sig_deg = out_deg_q;
  assign out.n_era = out_nera_q;
  assign out.fail = out_fail_q;
  assign out.overflow = out_ovf_q;
  assign out.skip = out_skip_q;
  assign out.ctx = out_ctx_q;
endmodule
