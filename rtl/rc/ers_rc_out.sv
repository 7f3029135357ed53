// ers_rc_out: output stage of the packer: lane masking, bitmap merge, the combiner's vote stage
// and the registered dec_out / enc_out beats.
// Single-copy path (encode, decode, rebuild): the beat formed in cycle t from copy 0 and the bitmap is
// registered on dec_out or enc_out at the end of cycle t (single_ok: output register free and
// the vote stage empty, so order holds when a combine job precedes).
// Combine path: the beat's three copies go into the vote stage register in cycle t, are voted
// in cycle t+1 and registered on dec_out: one cycle more latency, the same one beat a cycle.
// The vote rule (majority or strict) travels with the beat, so jobs of either rule can follow
// each other back to back.
// Lanes: pad lanes lane_vld = 0, symbol 0; data lanes the symbol, era = bitmap bit, rebuild
// list flag (single-copy path) or vote disagreement; punctured lanes symbol 0, era = 1. A dummy beat (cut read) keeps the lane
// framing with zero symbols and no data erasures.
// Handshakes: dec_out and enc_out valid/ready, valid and payload from registers; the two
// share the payload registers (one carries a beat at a time).
module ers_rc_out #(
    parameter int P = 16
) (
    input  logic                                         clk,
    input  logic                                         rst,
    // beat from the sequencer
    input  logic                                         emit_s,
    input  logic                                         emit_v,
    input  logic             [P-1:0]                     bt_pad,
    input  logic             [P-1:0]                     bt_dat,
    input  logic             [P-1:0]                     bt_pun,
    input  logic                                         bt_dummy,
    input  logic                                         bt_sof,
    input  logic                                         bt_eof,
    input  logic                                         bt_enc,
    input  logic                                         bt_three,
    input  logic                                         bt_strict,
    input  logic                                         bt_bmp,
    input  ers_pkg::cw_ctx_t                             bt_ctx,
    input  logic             [P-1:0]                     bt_lst,     // rebuild list erasures
    // read-out of the rings
    input  logic             [P-1:0][ers_pkg::SYM_W-1:0] x0,
    input  logic             [P-1:0][ers_pkg::SYM_W-1:0] x1,
    input  logic             [P-1:0][ers_pkg::SYM_W-1:0] x2,
    input  logic             [P-1:0]                     bm,
    // sink state
    output logic                                         single_ok,
    output logic                                         comb_ok,
    // symbol streams
           ers_sym_if.src                                dec_out,
           ers_sym_if.src                                enc_out
);
  import ers_pkg::*;

  // ---------------------------------------------------------------- vote stage
  logic v_valid_q;
  logic [P-1:0][SYM_W-1:0] v_x0_q;
  logic [P-1:0][SYM_W-1:0] v_x1_q;
  logic [P-1:0][SYM_W-1:0] v_x2_q;
  logic [P-1:0] v_bm_q;
  logic [P-1:0] v_pad_q;
  logic [P-1:0] v_dat_q;
  logic [P-1:0] v_pun_q;
  logic v_dummy_q;
  logic v_sof_q;
  logic v_eof_q;
  logic v_three_q;
  logic v_strict_q;
  cw_ctx_t v_ctx_q;
  logic [P-1:0][SYM_W-1:0] vote_sym;
  logic [P-1:0] vote_dis;

  // ---------------------------------------------------------------- output registers
  logic dec_v_q;
  logic enc_v_q;
  logic [P-1:0][SYM_W-1:0] o_sym_q;
  logic [P-1:0] o_era_q;
  logic [P-1:0] o_vld_q;
  logic o_sof_q;
  logic o_eof_q;
  cw_ctx_t o_ctx_q;
  logic out_free;
  logic v_move;

  assign out_free = (!dec_v_q || dec_out.ready) && (!enc_v_q || enc_out.ready);
  assign v_move = v_valid_q && out_free;
  assign single_ok = out_free && !v_valid_q;
  assign comb_ok = !v_valid_q || out_free;

  ers_rc_vote #(
      .P(P)
  ) u_vote (
      .s0(v_x0_q),
      .s1(v_x1_q),
      .s2(v_x2_q),
      .three(v_three_q),
      .strict(v_strict_q),
      .sym(vote_sym),
      .dis(vote_dis)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      v_valid_q <= 1'b0;
      dec_v_q   <= 1'b0;
      enc_v_q   <= 1'b0;
    end else begin
      v_valid_q <= emit_v || (v_valid_q && !out_free);
      if (emit_s) begin
        dec_v_q <= !bt_enc;
        enc_v_q <= bt_enc;
      end else if (v_move) begin
        dec_v_q <= 1'b1;
        enc_v_q <= 1'b0;
      end else if (out_free) begin
        dec_v_q <= 1'b0;
        enc_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_v) begin
      v_x0_q <= x0;
      v_x1_q <= x1;
      v_x2_q <= x2;
      v_bm_q <= bt_bmp ? bm : '0;
      v_pad_q <= bt_pad;
      v_dat_q <= bt_dat;
      v_pun_q <= bt_pun;
      v_dummy_q <= bt_dummy;
      v_sof_q <= bt_sof;
      v_eof_q <= bt_eof;
      v_three_q <= bt_three;
      v_strict_q <= bt_strict;
      v_ctx_q <= bt_ctx;
    end
  end

  // Lane finish: masks applied to the symbols and erasure flags of one beat.
  always_ff @(posedge clk) begin
    if (emit_s) begin
      for (int l = 0; l < P; l++) begin
        o_sym_q[l] <= (bt_dat[l] && !bt_dummy) ? x0[l] : '0;
        o_era_q[l] <= bt_pun[l] || (bt_dat[l] && !bt_dummy && ((bt_bmp && bm[l]) || bt_lst[l]));
      end
      o_vld_q <= ~bt_pad;
      o_sof_q <= bt_sof;
      o_eof_q <= bt_eof;
      o_ctx_q <= bt_ctx;
    end else if (v_move) begin
      for (int l = 0; l < P; l++) begin
        o_sym_q[l] <= (v_dat_q[l] && !v_dummy_q) ? vote_sym[l] : '0;
        o_era_q[l] <= v_pun_q[l] || (v_dat_q[l] && !v_dummy_q && (v_bm_q[l] || vote_dis[l]));
      end
      o_vld_q <= ~v_pad_q;
      o_sof_q <= v_sof_q;
      o_eof_q <= v_eof_q;
      o_ctx_q <= v_ctx_q;
    end
  end

  assign dec_out.valid = dec_v_q;
  assign dec_out.sym = o_sym_q;
  assign dec_out.era = o_era_q;
  assign dec_out.lane_vld = o_vld_q;
  assign dec_out.sof = o_sof_q;
  assign dec_out.eof = o_eof_q;
  assign dec_out.ctx = o_ctx_q;
  assign enc_out.valid = enc_v_q;
  assign enc_out.sym = o_sym_q;
  assign enc_out.era = o_era_q;
  assign enc_out.lane_vld = o_vld_q;
  assign enc_out.sof = o_sof_q;
  assign enc_out.eof = o_eof_q;
  assign enc_out.ctx = o_ctx_q;
endmodule
