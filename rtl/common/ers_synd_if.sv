// ers_synd_if: syndromes of one codeword, syndrome computer to erasure unit and rebuild unit.
// synd[j] = r(alpha^(fcr+j)) for j < n-k of the codeword's profile; entries j >= n-k are zero.
// n_era = the codeword's erased lanes (era and lane_vld), saturated at 2^CNT_W-1.
// Handshake: valid/ready, one transfer per codeword, payload stable while valid and not ready.
interface ers_synd_if #(
    parameter int T_MAX = 16
) (
    input logic clk,
    input logic rst
);
  import ers_pkg::*;

  logic valid;
  logic ready;
  logic [2*T_MAX-1:0][SYM_W-1:0] synd;
  logic [CNT_W-1:0] n_era;
  cw_ctx_t ctx;

  modport src(output valid, output synd, output n_era, output ctx, input ready);
  modport dst(input valid, input synd, input n_era, input ctx, output ready);
  modport mon(input valid, input synd, input n_era, input ctx, input ready);
endinterface
