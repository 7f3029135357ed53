// ers_loc_if: key-equation result of one codeword, solver bank to Chien search / evaluator.
// lambda is the errata locator (errors and erasures). omega is the high-order errata evaluator of
// the RiBM: omega[j] = coefficient (n-k)+j of lambda(x)*S(x), S(x) = sum_{j<n-k} synd[j] x^j
// (the plain syndromes). lambda and omega may carry one common nonzero scale factor. Error
// value at position i, X = alpha^i: X^(-(fcr+n-k)) * omega(X^-1) / lambda_odd(X^-1), where
// lambda_odd holds the odd-degree terms of lambda (equal to X^(1-fcr) * omega_low(X^-1) /
// lambda'(X^-1) with the classic evaluator omega_low = lambda*S mod x^(n-k)).
// lam_deg is the degree of lambda; fail is the solver's degree failure (lambda degree differs
// from its BM length L, or 2L-e > n-k); overflow is passed on from the erasure unit.
// Handshake: valid/ready, one transfer per codeword, payload stable while valid and not ready.
interface ers_loc_if #(
    parameter int T_MAX = 16
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [2*T_MAX:0][SYM_W-1:0] lambda;  // lambda[0..n-k]
  logic [2*T_MAX-1:0][SYM_W-1:0] omega;  // omega[0..n-k-1], zero above
  logic [CNT_W-1:0] lam_deg;
  logic [CNT_W-1:0] n_era;
  logic fail;
  logic overflow;
  cw_ctx_t ctx;

  modport src(
      output valid,
      output lambda,
      output omega,
      output lam_deg,
      output n_era,
      output fail,
      output overflow,
      output ctx,
      input ready
  );
  modport dst(
      input valid,
      input lambda,
      input omega,
      input lam_deg,
      input n_era,
      input fail,
      input overflow,
      input ctx,
      output ready
  );
  modport mon(
      input valid,
      input lambda,
      input omega,
      input lam_deg,
      input n_era,
      input fail,
      input overflow,
      input ctx,
      input ready
  );
endinterface
