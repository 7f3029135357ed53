// ers_kes_if: solver input of one codeword, erasure unit to rebuild unit and rebuild unit to
// key-equation solver bank.
// tsyn = the errata syndromes: coefficients e..e+(n-k)-1 of the full product S(x)*Gamma(x)
// (tsyn[i] = coefficient e+i; equal to S when e = 0; zero at and above n-k), gamma = the
// erasure locator prod(1 - X_j x) over the e erasure positions X_j = alpha^i (gamma[0] = 1),
// n_era = e. overflow: e > n-k; the solver passes the codeword through as uncorrectable.
// skip: a rebuild codeword decided by the rebuild unit; the bank passes it on like an overflow
// (no solver iterations) so that the Chien search drops its erasure flags in stream order.
// Handshake: valid/ready, one transfer per codeword, payload stable while valid and not ready.
interface ers_kes_if #(
    parameter int T_MAX = 16
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [2*T_MAX-1:0][SYM_W-1:0] tsyn;  // errata syndromes Q_0..Q_(n-k-1), zero above
  logic [2*T_MAX:0][SYM_W-1:0] gamma;  // erasure locator coefficients, degree n_era
  logic [CNT_W-1:0] n_era;  // erasures (valid when overflow = 0)
  logic overflow;  // more than n-k erasures
  logic skip;  // decided by the rebuild unit: no solver run, no Chien output
  cw_ctx_t ctx;

  modport src(
      output valid,
      output tsyn,
      output gamma,
      output n_era,
      output overflow,
      output skip,
      output ctx,
      input ready
  );
  modport dst(
      input valid,
      input tsyn,
      input gamma,
      input n_era,
      input overflow,
      input skip,
      input ctx,
      output ready
  );
  modport mon(
      input valid,
      input tsyn,
      input gamma,
      input n_era,
      input overflow,
      input skip,
      input ctx,
      input ready
  );
endinterface
