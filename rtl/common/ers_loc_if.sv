// ers_loc_if: key-equation result of one codeword, solver bank to Chien search / evaluator.
// sigma is the error locator (the errors' part of the errata locator; degree sig_deg, at most
// T_MAX when fail = 0); gamma is the erasure locator of the erasure unit, passed on unchanged
// (gamma[0] = 1, degree n_era); the errata locator is psi(x) = sigma(x)*gamma(x). omega is the
// high-order errata evaluator: omega[j] = coefficient (n-k)+j of psi(x)*S(x), S(x) = sum over
// j < n-k of synd[j] x^j (the plain syndromes). sigma and omega carry one common nonzero scale
// factor; gamma carries none. Position i, X = alpha^i, is an error when sigma(X^-1) = 0 and an
// erasure when gamma(X^-1) = 0; its errata value is X^(-(fcr+n-k)) * omega(X^-1) / psi_odd(X^-1)
// with psi_odd = sigma_odd*gamma + sigma*gamma_odd, where p_odd holds the odd-degree terms of p
// (psi_odd(X^-1) = X^-1 psi'(X^-1)). fail is the solver's degree failure (sigma's degree differs
// from its BM length L, or 2L+e > n-k); overflow (e > n-k) is passed on from the erasure unit;
// with overflow set, sigma = 1, omega = 0 and gamma is not defined.
// skip: passed on from the erasure side (ers_kes_if): the Chien search consumes the codeword's
// erasure flags and sends no errata row and no decision for it.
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
  logic [T_MAX:0][SYM_W-1:0] sigma;  // sigma[0..T_MAX], zero above sig_deg
  logic [2*T_MAX:0][SYM_W-1:0] gamma;  // gamma[0..n_era], zero above
  logic [2*T_MAX-1:0][SYM_W-1:0] omega;  // omega[0..n-k-1], zero above
  logic [CNT_W-1:0] sig_deg;
  logic [CNT_W-1:0] n_era;
  logic fail;
  logic overflow;
  logic skip;  // decided by the rebuild unit: no solver run, no Chien output
  cw_ctx_t ctx;

  modport src(
      output valid,
      output sigma,
      output gamma,
      output omega,
      output sig_deg,
      output n_era,
      output fail,
      output overflow,
      output skip,
      output ctx,
      input ready
  );
  modport dst(
      input valid,
      input sigma,
      input gamma,
      input omega,
      input sig_deg,
      input n_era,
      input fail,
      input overflow,
      input skip,
      input ctx,
      output ready
  );
  modport mon(
      input valid,
      input sigma,
      input gamma,
      input omega,
      input sig_deg,
      input n_era,
      input fail,
      input overflow,
      input skip,
      input ctx,
      input ready
  );
endinterface
