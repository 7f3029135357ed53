// ers_errata_if: error values of one row (beat) of a codeword, to the codeword buffer, from the
// Chien search or the rebuild unit (two instances, one per source).
// Slot-addressed: ctx.buf_slot names the buffer slot that holds the codeword, row the row of that
// slot. Row b covers positions n+z-1-b*P-l in lane l, the order in which the slot was filled.
// val[l] is the value XORed into lane l at release. A source sends the rows of one codeword in
// ascending order and may skip rows: a row not sent reads as zero. last marks the codeword's
// final row (its errata are then complete); every codeword that a source decides gets its rows
// through last from that source, the buffer waiting for them: the Chien search sends every row
// 0..B-1 of every codeword it decides (ok or not, discarded included), the rebuild unit the
// rows of each rebuilt codeword that hold an erased position (row 0 alone when none does). The codeword's decision comes on ers_dec_if independently
// of the rows (before, between or after them), from the same source.
// Handshake: valid/ready, payload stable while valid and not ready.
interface ers_errata_if #(
    parameter int P = 16
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [BEAT_W-1:0] row;
  logic [P-1:0][SYM_W-1:0] val;
  logic last;
  cw_ctx_t ctx;

  modport src(output valid, output row, output val, output last, output ctx, input ready);
  modport dst(input valid, input row, input val, input last, input ctx, output ready);
  modport mon(input valid, input row, input val, input last, input ctx, input ready);
endinterface
