// ers_dm_pack: byte packer of the data channel.
// Stage 1 drops the lanes with lane_vld = 0 and packs the remaining symbols LSB first into a bit
// string, 8 bits per symbol in GF(2^8) and 10 in GF(2^10) (field of the codeword's profile); the
// valid lanes of a beat are contiguous (front pad lanes first, punctured or unused lanes last).
// A codeword is discarded whole, as its first beat says (discard can rise later within a cut
// codeword; its bytes are then still written, the write engine clears them for the failed job),
// so every codeword gives cw_bytes of its profile or none. Stage 1 also counts the codeword's bits
// left over from its previous beat and the whole bytes of this one (the last beat rounded up to
// a byte with zero bits), so that stage 2 only shifts: it adds the left-over bits, takes those
// bytes and appends them to a byte accumulator, which offers the job's bytes densely in bus
// beats and ends the job's byte stream with last (the final beat may be partial, and is empty
// when no byte is left for it).
// Promise: with the first beat of a codeword that is not discarded, prom_valid / prom_bytes
// announce its cw_bytes to the write engine; they all follow without waiting for the AXI write
// side (the codeword's source is already delivering it).
// Handshakes: in_ready is a register (skid buffer after stage 1); out.valid and the payload come
// from the accumulator's registers and the stage 2 register through the byte shift, never from
// out.ready. Latency: an output beat holding an input beat's bytes is offered in the cycle after
// that input beat's handshake. Throughput: one input beat per cycle while a beat carries at most
// DW/8 bytes; up to DW/8 output bytes per cycle.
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
    input logic in_sof,
    input logic in_eof,
    input logic [ers_pkg::PROF_W-1:0] in_prof,
    input logic in_discard,  // no bytes from this codeword
    input logic in_last_cw,  // last codeword of the job
    // profile table (field per profile)
    ers_prof_if.user prof,
    // dense byte stream of the data channel, and the bytes promised ahead of it
    ers_wrdata_if.src out,
    output logic prom_valid,
    output logic [ers_pkg::CWB_W-1:0] prom_bytes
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
  logic a_take;
  logic a_ready;
  logic in_fire;
  logic [F_W-1:0] f_q;  // bytes held in the accumulator
  logic endp_q;  // the job's bytes are all in the accumulator

  // A chunk is taken while the accumulator holds less than a beat, whatever out.ready says.
  assign a_ready = (f_q <= F_W'(BW - 1)) && !endp_q;
  assign a_take  = a_valid && a_ready;
  assign in_fire = in_valid && in_ready;

  // ---------------------------------------------------------------- stage 1: lanes to bits
  logic [P-1:0] lv;
  logic [V_W-1:0] nvalid;
  logic [LANE_W-1:0] lead;  // front lanes without a symbol
  logic [P-1:0][SYM_W-1:0] shifted;
  logic gf10;
  logic discard;  // the codeword is discarded (taken from its first beat)
  logic disc_q;
  logic [CWB_W-1:0] cw_bytes;
  logic [CK_W-1:0] chunk;
  logic [NB_W-1:0] nbits;
  logic [2:0] r1_q;  // bits of the codeword left over from its previous beat (stage 1 count)
  logic [TB_W-1:0] tbits;
  logic [CN_W-1:0] nb;  // whole bytes that this beat completes
  logic [CK_W-1:0] a_chunk;
  logic [2:0] a_r;
  logic [CN_W-1:0] a_nb;
  logic a_jend;  // ends the job's last codeword

  assign discard = in_sof ? in_discard : disc_q;
  assign lv      = discard ? '0 : in_lane_vld;

  always_ff @(posedge clk) begin
    if (rst) disc_q <= 1'b0;
    else if (in_fire && in_sof) disc_q <= in_discard;
  end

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
    gf10     = 1'b0;
    cw_bytes = '0;
    for (int p = 0; p < N_PROFILES; p++) begin
      if (in_prof == PROF_W'(p)) begin
        gf10     = (prof.cfg[p].field == FIELD_GF10);
        cw_bytes = prof.cw_bytes[p];
      end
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

  // nvalid x 10 or x 8 as shifts and one add.
  assign nbits = gf10 ? ((NB_W'(nvalid) << 3) + (NB_W'(nvalid) << 1)) : (NB_W'(nvalid) << 3);

  // The byte count of the beat, from the bits left over by the codeword's previous beat. The
  // count runs in stage 1, beats in the same order as stage 2 takes them, so that stage 2 holds
  // no adder between the skid register and the accumulator.
  assign tbits = TB_W'(r1_q) + TB_W'(nbits);
  assign nb    = in_eof ? CN_W'((tbits + TB_W'(7)) >> 3) : CN_W'(tbits >> 3);

  always_ff @(posedge clk) begin
    if (rst) r1_q <= '0;
    else if (in_fire) r1_q <= in_eof ? 3'd0 : tbits[2:0];
  end

  ers_skid #(
      .W(CK_W + 3 + CN_W + 1)
  ) u_s1 (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({chunk, r1_q, nb, in_eof && in_last_cw}),
      .out_valid(a_valid),
      .out_ready(a_ready),
      .out_data ({a_chunk, a_r, a_nb, a_jend})
  );

  assign prom_valid = in_fire && in_sof && !in_discard;
  assign prom_bytes = cw_bytes;

  // ---------------------------------------------------------------- stage 2: bytes to beats
  // The left-over bits (a_r of them, the codeword's previous beat's last partial byte) sit
  // below the chunk; the byte after the a_nb whole ones keeps the new left-over bits.
  logic [7:0] res_q;
  logic [7:0] res_mask;
  logic [CB_W-1:0] comb;
  logic [7:0] res_next;
  logic [CB_W-1:0] bytes_out;

  assign res_mask = (8'd1 << a_r) - 8'd1;
  assign comb = ({8'b0, a_chunk} << a_r) | CB_W'(res_q & res_mask);

  always_comb begin
    res_next  = '0;
    bytes_out = '0;
    for (int i = 0; i < CH_BYTES; i++) begin
      if (CN_W'(i) == a_nb) res_next = comb[8*i+:8];
      if (CN_W'(i) < a_nb) bytes_out[8*i+:8] = comb[8*i+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (a_take) res_q <= res_next;
  end

  // The accumulator: the held bytes, then the new whole bytes appended after them.
  logic [8*ACC_BYTES-1:0] acc_q;
  logic [8*ACC_BYTES-1:0] held;
  logic [8*ACC_BYTES-1:0] added;
  logic [8*ACC_BYTES-1:0] window;
  logic [F_W-1:0] total;
  logic endp;
  logic have_full;
  logic have_last;
  logic emit;

  always_comb begin
    held = '0;
    for (int i = 0; i < ACC_BYTES; i++) begin
      if (F_W'(i) < f_q) held[8*i+:8] = acc_q[8*i+:8];
    end
  end

  // New bytes appended after the held ones: f_q < BW whenever a chunk is taken.
  always_comb begin
    added = (8 * ACC_BYTES)'(bytes_out);
    for (int k = 0; k < BEAT_LG; k++) begin
      if (f_q[k]) added = added << (8 << k);
    end
    if (!a_take) added = '0;
  end

  // The beat on offer is the first BW bytes of the window. It stays unchanged until taken: no
  // chunk is taken while a full beat is held, and after the job's last chunk none at all.
  assign window     = held | added;
  assign total      = f_q + (a_take ? F_W'(a_nb) : '0);
  assign endp       = endp_q || (a_take && a_jend);
  assign have_last  = endp && (total <= F_W'(BW));
  assign have_full  = (total >= F_W'(BW));
  assign emit       = out.valid && out.ready;

  assign out.valid  = have_full || have_last;
  assign out.data   = window[8*BW-1:0];
  assign out.nbytes = have_last ? OB_W'(total) : OB_W'(BW);
  assign out.last   = have_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      f_q    <= '0;
      endp_q <= 1'b0;
    end else begin
      if (emit && have_last) f_q <= '0;
      else if (emit) f_q <= total - F_W'(BW);
      else f_q <= total;
      endp_q <= endp && !(emit && have_last);
    end
  end

  always_ff @(posedge clk) begin
    if (a_take || emit) acc_q <= emit ? (window >> (8 * BW)) : window;
  end
endmodule
