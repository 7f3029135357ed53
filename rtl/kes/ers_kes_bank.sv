// ers_kes_bank: N_SOLVERS key-equation solvers (ers_kes) used in strict rotation.
// Codeword c goes to solver c mod N_SOLVERS and its result is taken from the same solver in the
// same turn, so results leave in arrival order whatever each codeword's n-k or e. Two one-hot
// rotation pointers: dispatch advances on every in transfer, collect on every out transfer.
// A solver takes its next codeword while its previous result still waits in its output
// register, so a solver whose turn is late in the collect rotation does not stall dispatch
// until it has both a finished result and a codeword in work.
// Latency: that of ers_kes (no added stage). Throughput: one codeword per cycle into idle
// solvers; sustained, one per (solver initiation interval / N_SOLVERS) cycles.
// Handshakes: valid/ready. in.ready is the dispatch solver's in.ready, a register selected by a
// register; out.valid and the result are the collect solver's output registers, selected the
// same way.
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
    // errata locator and evaluator to the Chien search
          ers_loc_if.src   out
);
  import ers_pkg::*;

  localparam int NS = 2 * T_MAX;
  localparam int NL = 2 * T_MAX + 1;

  if (T_MAX < 1) begin : g_bad_t_max
    $fatal(1, "ers_kes_bank: T_MAX must be at least 1");
  end
  if (N_SOLVERS < 1) begin : g_bad_solvers
    $fatal(1, "ers_kes_bank: N_SOLVERS must be at least 1");
  end

  // ---------------------------------------------------------------- rotation pointers
  logic [N_SOLVERS-1:0] disp_sel;  // solver that takes the next codeword (one-hot)
  logic [N_SOLVERS-1:0] coll_sel;  // solver whose result leaves next (one-hot)
  logic fire_in;
  logic fire_out;

  assign fire_in  = in.valid && in.ready;
  assign fire_out = out.valid && out.ready;

  logic [N_SOLVERS-1:0] disp_rot;  // pointers moved on by one solver
  logic [N_SOLVERS-1:0] coll_rot;

  if (N_SOLVERS == 1) begin : g_one
    assign disp_rot = disp_sel;
    assign coll_rot = coll_sel;
  end else begin : g_rot
    assign disp_rot = {disp_sel[N_SOLVERS-2:0], disp_sel[N_SOLVERS-1]};
    assign coll_rot = {coll_sel[N_SOLVERS-2:0], coll_sel[N_SOLVERS-1]};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      disp_sel <= N_SOLVERS'(1);
      coll_sel <= N_SOLVERS'(1);
    end else begin
      if (fire_in) disp_sel <= disp_rot;
      if (fire_out) coll_sel <= coll_rot;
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
  logic [N_SOLVERS-1:0] sout_valid;
  logic [N_SOLVERS-1:0][NL-1:0][SYM_W-1:0] sout_lambda;
  logic [N_SOLVERS-1:0][NS-1:0][SYM_W-1:0] sout_omega;
  logic [N_SOLVERS-1:0][CNT_W-1:0] sout_deg;
  logic [N_SOLVERS-1:0][CNT_W-1:0] sout_nera;
  logic [N_SOLVERS-1:0] sout_fail;
  logic [N_SOLVERS-1:0] sout_ovf;
  cw_ctx_t [N_SOLVERS-1:0] sout_ctx;

  for (genvar g = 0; g < N_SOLVERS; g++) begin : g_solver
    // The payload goes to every solver; only the dispatch solver sees valid.
    assign sin[g].valid = in.valid && disp_sel[g];
    assign sin[g].tsyn = in.tsyn;
    assign sin[g].gamma = in.gamma;
    assign sin[g].n_era = in.n_era;
    assign sin[g].overflow = in.overflow;
    assign sin[g].ctx = in.ctx;
    assign sin_ready[g] = sin[g].ready;

    ers_kes #(
        .T_MAX     (T_MAX),
        .N_PROFILES(N_PROFILES)
    ) u_kes (
        .clk (clk),
        .rst (rst),
        .in  (sin[g]),
        .prof(prof),
        .out (sout[g])
    );

    assign sout[g].ready = out.ready && coll_sel[g];
    assign sout_valid[g] = sout[g].valid;
    assign sout_lambda[g] = sout[g].lambda;
    assign sout_omega[g] = sout[g].omega;
    assign sout_deg[g] = sout[g].lam_deg;
    assign sout_nera[g] = sout[g].n_era;
    assign sout_fail[g] = sout[g].fail;
    assign sout_ovf[g] = sout[g].overflow;
    assign sout_ctx[g] = sout[g].ctx;
  end

  assign in.ready = |(disp_sel & sin_ready);

  // ---------------------------------------------------------------- result select
  // AND-OR multiplexer by the one-hot collect pointer.
  always_comb begin
    out.valid = |(coll_sel & sout_valid);
    out.lambda = '0;
    out.omega = '0;
    out.lam_deg = '0;
    out.n_era = '0;
    out.fail = 1'b0;
    out.overflow = 1'b0;
    out.ctx = '0;
    for (int g = 0; g < N_SOLVERS; g++) begin
      if (coll_sel[g]) begin
        out.lambda = out.lambda | sout_lambda[g];
        out.omega = out.omega | sout_omega[g];
        out.lam_deg = out.lam_deg | sout_deg[g];
        out.n_era = out.n_era | sout_nera[g];
        out.fail = out.fail | sout_fail[g];
        out.overflow = out.overflow | sout_ovf[g];
        out.ctx = out.ctx | sout_ctx[g];
      end
    end
  end
endmodule
