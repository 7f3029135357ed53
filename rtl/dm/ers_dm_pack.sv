// ers_dm_pack: byte packer of the data channel.
// Stage 1 drops the lanes with lane_vld = 0 (all lanes of a discarded codeword) and packs the
// remaining symbols LSB first into a bit string, 8 bits per symbol in GF(2^8) and 10 bits in
// GF(2^10) (field of the codeword's profile); the valid lanes of a beat are contiguous (front
// pad lanes first, punctured or unused lanes last). Stage 2 adds the codeword's bits left over
// from its previous beat and passes on the whole bytes; the codeword's last beat is rounded up
// to a byte with zero bits, so the next codeword starts on a byte boundary. Stage 3 packs the
// bytes of a job densely into bus beats and ends the job's byte stream with last (the final
// beat may be partial, and is empty when the whole job was discarded).
// Handshakes: in_ready depends on the stages' registers only. Latency: three cycles from the
// input beat to the first output beat that holds its bytes. Throughput: one input beat per
// cycle while a beat carries at most DW/8 bytes; up to DW/8 output bytes per cycle.
module ers_dm_pack #(
    parameter int P = 16,  // symbol lanes
    parameter int DW = 128,  // AXI data width
    parameter int N_PROFILES = 8
) (
    input logic clk,
    input logic rst,
    // merged codeword stream
    input logic in_valid,
    output logic in_ready,
    input logic [P-1:0][ers_pkg::SYM_W-1:0] in_sym,
    input logic [P-1:0] in_lane_vld,
    input logic in_eof,
    input logic [ers_pkg::PROF_W-1:0] in_prof,
    input logic in_discard,  // no bytes from this codeword
    input logic in_last_cw,  // last codeword of the job
    // profile table (field per profile)
    ers_prof_if.user prof,
    // dense byte stream of the data channel
    ers_wrdata_if.src out
);
  import ers_pkg::*;

  localparam int BW = DW / 8;
  localparam int BEAT_LG = $clog2(BW);
  localparam int LANE_W = $clog2(P);
  localparam int V_W = $clog2(P + 1);
  localparam int CK_W = P * SYM_W;  // packed symbol bits of one beat, at most
  localparam int NB_W = $clog2(CK_W + 1);
  localparam int CB_W = CK_W + 8;  // with up to 7 bits left over from the previous beat
  localparam int CH_BYTES = CB_W / 8;
  localparam int TB_W = $clog2(CB_W + 1);
  localparam int CN_W = $clog2(CH_BYTES + 1);
  localparam int ACC_BYTES = BW - 1 + CH_BYTES;
  localparam int F_W = $clog2(ACC_BYTES + 1);
  localparam int OB_W = $clog2(BW) + 1;

  if (P < 4 || (P % 4) != 0 || (1 << LANE_W) != P) begin : g_bad_param0
    $fatal(1, "ers_dm_pack: P must be a power of two of at least 4");
  end
  if ((8 << BEAT_LG) != DW || DW < 32) begin : g_bad_param1
    $fatal(1, "ers_dm_pack: DW must be a power of two of at least 32");
  end
  if (out.DW != DW || prof.N_PROFILES != N_PROFILES) begin : g_bad_param2
    $fatal(1, "ers_dm_pack: interface parameters differ from the unit's");
  end

  // ---------------------------------------------------------------- flow control
  logic a_valid;
  logic b_valid;
  logic a_take;
  logic b_take;
  logic a_free;
  logic in_fire;
  logic [F_W-1:0] f_q;  // bytes held in the accumulator
  logic endp_q;  // the job's bytes are all in the accumulator

  assign b_take   = b_valid && (f_q <= F_W'(BW - 1)) && !endp_q;
  assign a_take   = a_valid && (!b_valid || b_take);
  assign a_free   = !a_valid || a_take;
  assign in_ready = a_free;
  assign in_fire  = in_valid && a_free;

  always_ff @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      a_valid <= in_fire || (a_valid && !a_take);
      b_valid <= a_take || (b_valid && !b_take);
    end
  end

  // ---------------------------------------------------------------- stage 1: lanes to bits
  logic [P-1:0] lv;
  logic [V_W-1:0] nvalid;
  logic [LANE_W-1:0] lead;  // front lanes without a symbol
  logic [P-1:0][SYM_W-1:0] shifted;
  logic gf10;
  logic [CK_W-1:0] chunk;
  logic [CK_W-1:0] a_chunk;
  logic [NB_W-1:0] a_nbits;
  logic a_eof;
  logic a_jend;  // ends the job's last codeword

  assign lv = in_discard ? '0 : in_lane_vld;

  always_comb begin
    nvalid = '0;
    for (int l = 0; l < P; l++) nvalid = nvalid + V_W'(lv[l]);
  end

  always_comb begin
    lead = '0;
    for (int l = P - 1; l >= 0; l--) begin
      if (lv[l]) lead = LANE_W'(l);
    end
  end

  always_comb begin
    gf10 = 1'b0;
    for (int p = 0; p < N_PROFILES; p++) begin
      if (in_prof == PROF_W'(p)) gf10 = (prof.cfg[p].field == FIELD_GF10);
    end
  end

  // Valid lanes moved down to lane 0 (a log2(P)-level shifter), lanes past the count cleared.
  always_comb begin
    shifted = in_sym;
    for (int k = 0; k < LANE_W; k++) begin
      if (lead[k]) shifted = shifted >> (SYM_W << k);
    end
    for (int l = 0; l < P; l++) begin
      if (V_W'(l) >= nvalid) shifted[l] = '0;
    end
  end

  always_comb begin
    chunk = '0;
    for (int l = 0; l < P; l++) begin
      if (gf10) chunk[SYM_W*l+:SYM_W] = shifted[l];
      else chunk[8*l+:8] = shifted[l][7:0];
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      a_chunk <= chunk;
      a_nbits <= gf10 ? NB_W'(nvalid) * NB_W'(SYM_W) : NB_W'(nvalid) * NB_W'(8);
      a_eof   <= in_eof;
      a_jend  <= in_eof && in_last_cw;
    end
  end

  // ---------------------------------------------------------------- stage 2: whole bytes
  logic [2:0] r_q;  // bits of the codeword left over from its previous beat
  logic [7:0] res_q;
  logic [7:0] res_mask;
  logic [CB_W-1:0] comb;
  logic [TB_W-1:0] tbits;
  logic [CN_W-1:0] nb;
  logic [7:0] res_next;
  logic [CB_W-1:0] bytes_out;
  logic [CB_W-1:0] b_bytes;
  logic [CN_W-1:0] b_nb;
  logic b_jend;

  assign res_mask = (8'd1 << r_q) - 8'd1;
  assign comb  = ({8'b0, a_chunk} << r_q) | CB_W'(res_q & res_mask);
  assign tbits = TB_W'(r_q) + TB_W'(a_nbits);
  assign nb    = a_eof ? CN_W'((tbits + TB_W'(7)) >> 3) : CN_W'(tbits >> 3);

  always_comb begin
    res_next  = '0;
    bytes_out = '0;
    for (int i = 0; i < CH_BYTES; i++) begin
      if (CN_W'(i) == nb) res_next = comb[8*i+:8];
      if (CN_W'(i) < nb) bytes_out[8*i+:8] = comb[8*i+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      r_q <= '0;
    end else if (a_take) begin
      r_q <= a_eof ? 3'd0 : tbits[2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (a_take) begin
      res_q   <= res_next;
      b_bytes <= bytes_out;
      b_nb    <= nb;
      b_jend  <= a_jend;
    end
  end

  // ---------------------------------------------------------------- stage 3: bus beats
  logic [8*ACC_BYTES-1:0] acc_q;
  logic [8*ACC_BYTES-1:0] held;
  logic [8*ACC_BYTES-1:0] added;
  logic [8*ACC_BYTES-1:0] window;
  logic [F_W-1:0] total;
  logic endp;
  logic out_free;
  logic emit;
  logic emit_last;

  always_comb begin
    held = '0;
    for (int i = 0; i < ACC_BYTES; i++) begin
      if (F_W'(i) < f_q) held[8*i+:8] = acc_q[8*i+:8];
    end
  end

  // New bytes appended after the held ones: f_q < BW whenever a chunk is taken.
  always_comb begin
    added = (8 * ACC_BYTES)'(b_bytes);
    for (int k = 0; k < BEAT_LG; k++) begin
      if (f_q[k]) added = added << (8 << k);
    end
    if (!b_take) added = '0;
  end

  assign window    = held | added;
  assign total     = f_q + (b_take ? F_W'(b_nb) : '0);
  assign endp      = endp_q || (b_take && b_jend);
  assign out_free  = !out.valid || out.ready;
  assign emit_last = out_free && endp && (total <= F_W'(BW));
  assign emit      = emit_last || (out_free && (total >= F_W'(BW)));

  always_ff @(posedge clk) begin
    if (rst) begin
      f_q       <= '0;
      endp_q    <= 1'b0;
      out.valid <= 1'b0;
    end else begin
      if (emit_last) f_q <= '0;
      else if (emit) f_q <= total - F_W'(BW);
      else f_q <= total;
      endp_q <= endp && !emit_last;
      if (emit) out.valid <= 1'b1;
      else if (out.ready) out.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take || emit) acc_q <= emit ? (window >> (8 * BW)) : window;
    if (emit) begin
      out.data   <= window[8*BW-1:0];
      out.nbytes <= emit_last ? OB_W'(total) : OB_W'(BW);
      out.last   <= emit_last;
    end
  end
endmodule
