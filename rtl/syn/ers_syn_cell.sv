// ers_syn_cell: one syndrome S_J of the P-parallel syndrome computer, the second register stage
// of the 16p-2s cell (thesis "Design and Implementation of 100 Gbps Reed-Solomon Decoders",
// section 4.1.2.1, 16p RS decoder). Lane l of a beat holds position (B-1-b)*P + (P-1-l), so
// Horner over beats gives S_J = acc*alpha^(J*P) + sum_l u_l*alpha^(J*(P-1-l)), where u_l is the
// lane symbol already scaled by alpha^(fcr*i) in stage 1. The lane and Horner factors are fixed
// powers of alpha, one constant matrix per field, summed in one XOR tree per output bit; the
// field select picks the GF(2^8) or GF(2^10) sum. On the first beat the feedback is zero.
// Latency: the accumulator and, on the last beat, the result register load at the end of the
// cycle in which beat_en is high (one cycle). The result register holds its value until the
// next last beat; the parent guarantees that it is free (read) by then.
module ers_syn_cell
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int J = 0
) (
    input  logic                      clk,
    // beat from stage 1
    input  logic                      beat_en,    // a beat moves into the accumulator
    input  logic                      beat_sof,   // first beat: no Horner feedback
    input  logic                      beat_eof,   // last beat: load the result register
    input  field_e                    beat_fld,
    input  logic   [P-1:0][SYM_W-1:0] beat_u,     // lane symbols scaled by alpha^(fcr*i)
    input  logic                      synd_keep,  // J < n-k of the codeword
    // result register
    output sym_t                      synd
);
  // Constant multiplier by c as a matrix: row i is the mask of input bits whose images under
  // multiplication by c have bit i set.
  typedef logic [SYM_W-1:0][SYM_W-1:0] cmat_t;
  typedef cmat_t [P-1:0] lane_mats_t;
  localparam int XW = (P + 1) * SYM_W;  // inputs of one output bit's XOR tree

  // Constant matrices of the lane and Horner multipliers; elaboration only, so left out of line
  // coverage.
  // verilator coverage_off
  function automatic cmat_t const_mat(input int e, input field_e fld);
    cmat_t m;
    sym_t  c;
    sym_t  col;
    int    width;
    m     = '0;
    c     = gf_alpha_pow(e, fld);
    width = (fld == FIELD_GF10) ? GF10_M : GF8_M;
    for (int k = 0; k < width; k++) begin
      col = gf_mul(c, sym_t'(1) << k, fld);
      for (int i = 0; i < SYM_W; i++) m[i][k] = col[i];
    end
    return m;
  endfunction

  function automatic lane_mats_t lane_mats(input field_e fld);
    lane_mats_t m;
    for (int l = 0; l < P; l++) m[l] = const_mat(J * (P - 1 - l), fld);
    return m;
  endfunction
  // verilator coverage_on

  localparam lane_mats_t LANE_GF8 = lane_mats(FIELD_GF8);
  localparam lane_mats_t LANE_GF10 = lane_mats(FIELD_GF10);
  localparam cmat_t HORNER_GF8 = const_mat(J * P, FIELD_GF8);
  localparam cmat_t HORNER_GF10 = const_mat(J * P, FIELD_GF10);

  sym_t acc;  // Horner accumulator
  sym_t acc_fb;  // feedback, zero on the first beat
  sym_t acc_nxt_gf8;
  sym_t acc_nxt_gf10;
  sym_t acc_nxt;

  assign acc_fb = beat_sof ? '0 : acc;

  // One XOR tree per output bit and field over every lane product and the Horner product; the
  // constant masks prune it to the bits that the matrices select.
  always_comb begin
    logic [XW-1:0] terms_gf8;
    logic [XW-1:0] terms_gf10;
    for (int i = 0; i < SYM_W; i++) begin
      for (int l = 0; l < P; l++) begin
        terms_gf8[l*SYM_W+:SYM_W]  = beat_u[l] & LANE_GF8[l][i];
        terms_gf10[l*SYM_W+:SYM_W] = beat_u[l] & LANE_GF10[l][i];
      end
      terms_gf8[P*SYM_W+:SYM_W]  = acc_fb & HORNER_GF8[i];
      terms_gf10[P*SYM_W+:SYM_W] = acc_fb & HORNER_GF10[i];
      acc_nxt_gf8[i]             = ^terms_gf8;
      acc_nxt_gf10[i]            = ^terms_gf10;
    end
  end

  assign acc_nxt = (beat_fld == FIELD_GF10) ? acc_nxt_gf10 : acc_nxt_gf8;

  // Datapath registers: accumulator on every beat, result register on the last beat.
  always_ff @(posedge clk) begin
    if (beat_en) acc <= acc_nxt;
    if (beat_en && beat_eof) synd <= synd_keep ? acc_nxt : '0;
  end
endmodule
