// ers_rbd_pkg: arithmetic helpers of the rebuild unit.
// gf_sq: the square in GF(2^m), a linear map (constant XOR network): the bits of a spread to
// the even powers, then reduced by the selected field polynomial. gf_cmul: product with one of
// two elaboration constants, the one of the selected field (a constant multiplier per field
// and a field multiplexer). Combinational, no state.
package ers_rbd_pkg;
  import ers_pkg::*;

  function automatic sym_t gf_sq(input sym_t a, input field_e fld);
    logic [2*SYM_W-2:0] spread;
    logic [2*SYM_W-2:0] poly8_wide;
    logic [2*SYM_W-2:0] poly10_wide;
    logic [2*SYM_W-2:0] red8;
    logic [2*SYM_W-2:0] red10;
    poly8_wide  = {{(2 * SYM_W - 2 - 10) {1'b0}}, GF8_POLY};
    poly10_wide = {{(2 * SYM_W - 2 - 10) {1'b0}}, GF10_POLY};
    spread      = '0;
    for (int i = 0; i < SYM_W; i++) begin
      spread[2*i] = a[i];
    end
    red8 = spread;
    for (int i = 2 * GF8_M - 2; i >= GF8_M; i--) begin
      red8 = red8 ^ ((poly8_wide << (i - GF8_M)) & {(2 * SYM_W - 1) {red8[i]}});
    end
    red10 = spread;
    for (int i = 2 * GF10_M - 2; i >= GF10_M; i--) begin
      red10 = red10 ^ ((poly10_wide << (i - GF10_M)) & {(2 * SYM_W - 1) {red10[i]}});
    end
    return (fld == FIELD_GF10) ? red10[SYM_W-1:0] : {2'b00, red8[GF8_M-1:0]};
  endfunction

  function automatic sym_t gf_cmul(input sym_t a, input sym_t c8, input sym_t c10,
                                   input field_e fld);
    return (fld == FIELD_GF10) ? gf_mul(a, c10, FIELD_GF10) : gf_mul(a, c8, FIELD_GF8);
  endfunction

endpackage
