// ers_csee_cmul: dual-field constant multiplier y = a * alpha^EXP in GF(2^8) or GF(2^10).
// Each field's product is a fixed XOR matrix: column i is alpha^EXP * alpha^i, so y is the XOR of
// the columns selected by the bits of a; the field select picks one of the two results.
// GF(2^8) operands have bits 9:8 at zero (those columns are zero), and so does the GF(2^8) result.
// Latency: none (combinational). Depth: an XOR tree of at most SYM_W inputs and one 2:1 mux.
module ers_csee_cmul
  import ers_pkg::*;
#(
    parameter int EXP = 0  // exponent of the constant factor alpha^EXP (any integer)
) (
    // field select and operand
    input  field_e fld,
    input  sym_t   a,
    // product
    output sym_t   y
);
  typedef logic [SYM_W-1:0][SYM_W-1:0] cols_t;

  // Columns of the constant matrix: column i = alpha^e * alpha^i (zero above bit m-1 of a).
  // Elaboration only, so left out of line coverage.
  // verilator coverage_off
  function automatic cols_t mul_cols(input int e, input field_e f);
    cols_t c;
    int    m;
    m    = (f == FIELD_GF10) ? GF10_M : GF8_M;
    c    = '0;
    c[0] = gf_alpha_pow(e, f);
    for (int i = 1; i < m; i++) c[i] = gf_mul(c[i-1], sym_t'(2), f);
    return c;
  endfunction
  // verilator coverage_on

  localparam cols_t COLS8 = mul_cols(EXP, FIELD_GF8);
  localparam cols_t COLS10 = mul_cols(EXP, FIELD_GF10);

  sym_t y8;
  sym_t y10;

  always_comb begin : p_products
    y8  = '0;
    y10 = '0;
    for (int i = 0; i < SYM_W; i++) begin
      y8  = y8 ^ (COLS8[i] & {SYM_W{a[i]}});
      y10 = y10 ^ (COLS10[i] & {SYM_W{a[i]}});
    end
  end

  assign y = (fld == FIELD_GF10) ? y10 : y8;
endmodule
