// ers_sym_if: symbol stream between datapath units (packer, syndrome, erasure, buffer, encoder).
// One beat carries P symbol lanes of SYM_W bits (GF(2^8) in the low 8 bits), a per-lane erasure
// flag and a per-lane valid flag, first and last beat of the codeword, and the codeword context.
// Decode framing: lane l of beat b holds codeword position i = n+z-1-b*P-l, z = (-n) mod P front
// pad lanes (valid = 0, symbol 0) come first, punctured parity positions come last as erasures.
// Handshake: a beat moves when valid and ready are both high; the source holds every payload
// field stable while valid is high and ready is low. The source drives from registers.
interface ers_sym_if #(
    parameter int P = 16
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [P-1:0][SYM_W-1:0] sym;  // lane symbols
  logic [P-1:0] era;  // lane is an erasure
  logic [P-1:0] lane_vld;  // lane holds a codeword position (0: front pad)
  logic sof;  // first beat of the codeword
  logic eof;  // last beat of the codeword
  cw_ctx_t ctx;  // constant over the beats of one codeword

  modport src(
      output valid,
      output sym,
      output era,
      output lane_vld,
      output sof,
      output eof,
      output ctx,
      input ready
  );
  modport dst(
      input valid,
      input sym,
      input era,
      input lane_vld,
      input sof,
      input eof,
      input ctx,
      output ready
  );
  modport mon(
      input valid,
      input sym,
      input era,
      input lane_vld,
      input sof,
      input eof,
      input ctx,
      input ready
  );
endinterface
