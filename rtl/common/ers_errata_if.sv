// ers_errata_if: error values of one row (beat) of a codeword, Chien search to codeword buffer.
// Row b covers positions n+z-1-b*P-l in lane l, the same row order in which the buffer was
// filled. val[l] is the value XORed into lane l at release (zero where no root was found).
// Rows of a codeword come in order 0..B-1; last marks row B-1. The codeword's decision comes on
// ers_dec_if independently of the rows (before, between or after them).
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
