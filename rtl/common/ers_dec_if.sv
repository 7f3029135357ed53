// ers_dec_if: decision of one codeword, to the codeword buffer, from the Chien search /
// evaluator or the rebuild unit (two instances, one per source).
// ok: correctable (no erasure overflow, no degree failure, and the error locator's roots in the
// valid positions that are not erasures equal its degree; or rebuilt by the rebuild unit); when
// ok is 0 the buffer releases the codeword unmodified. n_err: errors corrected (the error
// locator's degree when ok, else 0; 0 from the rebuild unit); n_era: erasures used. reason: why
// ok is 0 (UNC_NONE when ok). rbd: decided by the rebuild unit; unchecked: rebuilt with
// e = n-k, no errata syndrome left to check (rbd only). The Chien search drives both at 0.
// Slot-addressed: ctx.buf_slot names the buffer slot of the codeword. Each source gives its
// decisions in its own codeword order; the two sources interleave in any order.
// The Chien search's decision comes from its decision scan, which evaluates the error locator
// at 2P positions a cycle, so it may be offered before, between or after the codeword's errata
// rows.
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
  logic rbd;
  logic unchecked;
  cw_ctx_t ctx;

  modport src(
      output valid,
      output ok,
      output reason,
      output n_err,
      output n_era,
      output rbd,
      output unchecked,
      output ctx,
      input ready
  );
  modport dst(
      input valid,
      input ok,
      input reason,
      input n_err,
      input n_era,
      input rbd,
      input unchecked,
      input ctx,
      output ready
  );
  modport mon(
      input valid,
      input ok,
      input reason,
      input n_err,
      input n_era,
      input rbd,
      input unchecked,
      input ctx,
      input ready
  );
endinterface
