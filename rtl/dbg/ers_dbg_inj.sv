// ers_dbg_inj: error-injection stage on the decode stream, between the packer and the decode
// fork. A codeword is selected at its first beat (armed, not discarded, tag and index matching
// when asked); in its beat number inj_beat every lane in inj_lanes that holds a codeword
// position gets its symbol XORed with inj_sym (bits 9:8 dropped for GF(2^8) profiles) and,
// with erase, its erasure flag set. One-shot mode: fired pulses at the selected codeword's first
// beat and the monitor clears the arm bit. injected pulses (registered) for a codeword that got
// at least one symbol changed.
// Latency: one cycle (ers_skid: valid, ready and payload registered), one beat per cycle.
// Handshake: valid/ready on both sides; in.ready is a register.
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
  localparam int CTX_W = $bits(cw_ctx_t);
  localparam int PI_W = (N_PROFILES > 1) ? $clog2(N_PROFILES) : 1;
  localparam int BEAT_DW = P * SYM_W + 2 * P + 2 + CTX_W;

  logic                          in_fire;
  logic                          sel_first;  // this first beat selects its codeword
  logic                          sel_q;  // the codeword in progress is selected
  logic                          sel_now;
  logic [ BEAT_W-1:0]            beat_q;
  logic [ BEAT_W-1:0]            beat_now;
  logic                          hit;  // this beat is the injected one
  logic [      P-1:0]            lane_hit;
  logic [  SYM_W-1:0]            sym_mask;
  logic [      P-1:0][SYM_W-1:0] sym_d;
  logic [      P-1:0]            era_d;
  logic [BEAT_DW-1:0]            skid_in;
  logic [BEAT_DW-1:0]            skid_out;
  logic                          skid_in_ready;

  assign in_fire = in.valid && skid_in_ready;
  assign sel_first = arm && !in.ctx.discard && (!by_tag || slot_tag_match[in.ctx.slot]) &&
      (!by_index || in.ctx.cw_idx == inj_index);
  assign sel_now = in.sof ? sel_first : sel_q;
  assign beat_now = in.sof ? '0 : beat_q;
  assign hit = sel_now && (beat_now == inj_beat);
  assign lane_hit = hit ? (inj_lanes & in.lane_vld) : '0;
  assign sym_mask = (prof.cfg[PI_W'(in.ctx.prof)].field == FIELD_GF10) ? inj_sym :
      {2'b00, inj_sym[GF8_M-1:0]};

  always_comb begin
    for (int l = 0; l < P; l++) begin
      sym_d[l] = lane_hit[l] ? (in.sym[l] ^ sym_mask) : in.sym[l];
      era_d[l] = in.era[l] || (lane_hit[l] && erase);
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
      injected <= in_fire && (lane_hit != '0) && ((sym_mask != '0) || erase);
    end
  end

  // Registered stage.
  assign skid_in  = {sym_d, era_d, in.lane_vld, in.sof, in.eof, in.ctx};
  assign in.ready = skid_in_ready;

  ers_skid #(
      .W(BEAT_DW)
  ) u_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in.valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (skid_out)
  );

  assign {out.sym, out.era, out.lane_vld, out.sof, out.eof, out.ctx} = skid_out;
endmodule
