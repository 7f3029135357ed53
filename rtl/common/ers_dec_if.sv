// ers_dec_if: decision of one codeword, Chien search / evaluator to codeword buffer.
// ok: correctable (no erasure overflow, no degree failure, and the error locator's roots in the
// valid positions that are not erasures equal its degree); when ok is 0 the buffer releases the
// codeword unmodified. n_err: errors corrected (the error locator's degree when ok, else 0);
// n_era: erasures used. reason: why ok is 0 (UNC_NONE when ok).
// The decision comes from the Chien search's decision scan, which evaluates the error locator at
// 2P positions a cycle, so it may be offered before, between or after the codeword's errata
// rows; decisions come in codeword order, as the errata rows do, and the buffer pairs them with
// its slots in that order.
// Handshake: valid/ready, one transfer per codeword.
interface ers_dec_if (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic ok;
  unc_reason_e reason;
  logic [CNT_W-1:0] n_err;
  logic [CNT_W-1:0] n_era;
  cw_ctx_t ctx;

  modport src(
      output valid,
      output ok,
      output reason,
      output n_err,
      output n_era,
      output ctx,
      input ready
  );
  modport dst(
      input valid,
      input ok,
      input reason,
      input n_err,
      input n_era,
      input ctx,
      output ready
  );
  modport mon(
      input valid,
      input ok,
      input reason,
      input n_err,
      input n_era,
      input ctx,
      input ready
  );
endinterface
