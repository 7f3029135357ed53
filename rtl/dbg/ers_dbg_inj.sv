// ers_dbg_inj: error-injection stage on the decode stream, between the packer and the decode
// fork. A codeword is selected at its first beat (armed, not discarded, tag and index matching
// when asked); in its beat number inj_beat every lane in inj_lanes that holds a codeword
// position gets its symbol XORed with inj_sym (bits 9:8 dropped for GF(2^8) profiles) and,
// with erase, its erasure flag set. One-shot mode: fired pulses at the selected codeword's first
// beat and the monitor clears the arm bit. injected pulses (registered) for a codeword that got
// at least one symbol changed.
// The controls are sampled into shadow registers at the end of every cycle that holds no beat
// waiting at the input (offered and not taken), so a beat is changed by the values the shadows
// took before it was first offered, however long it waits. A register write reaches the
// shadows one cycle after it lands.
// Latency: one cycle. The selected beat is changed on its way into a two-entry skid buffer
// (ers_skid), whose output register drives the decode fork: the selection compare, the lane
// select and the XOR lie between the packer's output register and this stage's registers, and
// the fork's units see a registered stream, as every unit boundary of the decode stream does.
// Handshake: valid/ready on both sides; in.ready is a register (the skid entry is free), so
// the packer never sees the fork's ready combinationally.
module ers_dbg_inj
  import ers_pkg::*;
#(
    parameter int P = 16,
    parameter int N_PROFILES = 8
) (
    input  logic                           clk,
    input  logic                           rst,
    // decode stream in (packer) and out (fork)
           ers_sym_if.dst                  in,
           ers_sym_if.src                  out,
    // profile field of the codeword
           ers_prof_if.user                prof,
    // injection control (monitor registers)
    input  logic                           arm,
    input  logic                           every,           // one-shot when low
    input  logic                           by_tag,
    input  logic                           by_index,
    input  logic                           erase,
    input  logic            [  N_JOBS-1:0] slot_tag_match,  // slot's job tag equals INJ_TAG
    input  logic            [CW_IDX_W-1:0] inj_index,
    input  logic            [  BEAT_W-1:0] inj_beat,
    input  logic            [       P-1:0] inj_lanes,
    input  logic            [   SYM_W-1:0] inj_sym,
    // events
    output logic                           fired,           // a codeword was selected
    output logic                           injected         // registered: a codeword changed
);
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;

  // One beat of the stream, as the skid buffer holds it.
  typedef struct packed {
    logic [P-1:0][SYM_W-1:0] sym;
    logic [P-1:0]            era;
    logic [P-1:0]            lane_vld;
    logic                    sof;
    logic                    eof;
    cw_ctx_t                 ctx;
  } beat_t;
  localparam int BEAT_BITS = $bits(beat_t);

  logic                            in_fire;
  logic                            sel_first;  // this first beat selects its codeword
  logic                            sel_q;  // the codeword in progress is selected
  logic                            sel_now;
  logic  [  BEAT_W-1:0]            beat_q;
  logic  [  BEAT_W-1:0]            beat_now;
  logic                            hit;  // this beat is the injected one
  logic  [       P-1:0]            lane_hit;
  logic  [   SYM_W-1:0]            sym_mask;
  logic  [       P-1:0][SYM_W-1:0] sym_d;
  logic  [       P-1:0]            era_d;
  logic                            ctl_upd;  // no beat waits: the shadows may take new values
  logic                            in_ready;  // the skid buffer's entry is free
  beat_t                           beat_in;  // the input beat, changed where injected
  beat_t                           beat_out;
  logic                            arm_s;
  logic                            by_tag_s;
  logic                            by_index_s;
  logic                            erase_s;
  logic  [  N_JOBS-1:0]            tag_match_s;
  logic  [CW_IDX_W-1:0]            index_s;
  logic  [  BEAT_W-1:0]            beat_s;
  logic  [       P-1:0]            lanes_s;
  logic  [   SYM_W-1:0]            sym_s;

  assign in_fire = in.valid && in_ready;
  assign ctl_upd = !in.valid || in_ready;

  // Shadow controls. A one-shot selection clears the armed shadow at once, as the monitor
  // register clears in the same edge.
  always_ff @(posedge clk) begin
    if (rst) begin
      arm_s       <= 1'b0;
      by_tag_s    <= 1'b0;
      by_index_s  <= 1'b0;
      erase_s     <= 1'b0;
      tag_match_s <= '0;
      index_s     <= '0;
      beat_s      <= '0;
      lanes_s     <= '0;
      sym_s       <= '0;
    end else begin
      if (fired && !every) arm_s <= 1'b0;
      else if (ctl_upd) arm_s <= arm;
      if (ctl_upd) begin
        by_tag_s    <= by_tag;
        by_index_s  <= by_index;
        erase_s     <= erase;
        tag_match_s <= slot_tag_match;
        index_s     <= inj_index;
        beat_s      <= inj_beat;
        lanes_s     <= inj_lanes;
        sym_s       <= inj_sym;
      end
    end
  end

  assign sel_first = arm_s && !in.ctx.discard && (!by_tag_s || tag_match_s[in.ctx.slot]) &&
      (!by_index_s || in.ctx.cw_idx == index_s);
  assign sel_now = in.sof ? sel_first : sel_q;
  assign beat_now = in.sof ? '0 : beat_q;
  assign hit = sel_now && (beat_now == beat_s);
  assign lane_hit = hit ? (lanes_s & in.lane_vld) : '0;
  assign sym_mask = (prof.cfg[PI_W'(in.ctx.prof)].field == FIELD_GF10) ? sym_s :
      {2'b00, sym_s[GF8_M-1:0]};

  always_comb begin
    for (int l = 0; l < P; l++) begin
      sym_d[l] = lane_hit[l] ? (in.sym[l] ^ sym_mask) : in.sym[l];
      era_d[l] = in.era[l] || (lane_hit[l] && erase_s);
    end
  end

  // Codeword selection and beat count.
  always_ff @(posedge clk) begin
    if (rst) begin
      sel_q  <= 1'b0;
      beat_q <= '0;
    end else if (in_fire) begin
      sel_q  <= sel_now;
      beat_q <= beat_now + BEAT_W'(1);
    end
  end

  assign fired = in_fire && in.sof && sel_first;

  always_ff @(posedge clk) begin
    if (rst) begin
      injected <= 1'b0;
    end else begin
      injected <= in_fire && (lane_hit != '0) && ((sym_mask != '0) || erase_s);
    end
  end

  // Register stage: the changed beat enters the skid buffer, whose registers drive the fork.
  assign beat_in.sym = sym_d;
  assign beat_in.era = era_d;
  assign beat_in.lane_vld = in.lane_vld;
  assign beat_in.sof = in.sof;
  assign beat_in.eof = in.eof;
  assign beat_in.ctx = in.ctx;

  ers_skid #(
      .W(BEAT_BITS)
  ) u_stage (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in.valid),
      .in_ready (in_ready),
      .in_data  (beat_in),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (beat_out)
  );

  assign in.ready = in_ready;
  assign out.sym = beat_out.sym;
  assign out.era = beat_out.era;
  assign out.lane_vld = beat_out.lane_vld;
  assign out.sof = beat_out.sof;
  assign out.eof = beat_out.eof;
  assign out.ctx = beat_out.ctx;
endmodule
