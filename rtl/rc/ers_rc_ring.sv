// ers_rc_ring: one read stream of the packer: a ring of NR bus beats and the address tracker of
// the codeword framing on that stream.
// Addresses are absolute bit addresses modulo 2^AW of the stream since reset: beat w of the
// stream occupies bits [w*8P, (w+1)*8P), in ring slot w mod NR. At a job start the job's first
// byte is at J0 = {beats written, offset, 000} (the job's first beat is the next one to arrive).
// Per output beat the tracker holds: base, the bit address of lane 0 (before the data start on
// a codeword's first beat, where the pad lanes are); dstart, the first data bit; and endm1, the
// last data bit. A slot is free once dstart has passed it; the beat can be formed (avail) once
// the slot holding endm1 is written or being written. Read-out is outside (mem, base outputs).
// Stream states: IDLE (not used by the job), OPEN (beats stored until the last beat of the
// job's read command), DRAIN (job finished: beats up to the last one are taken and dropped),
// CLOSED (last beat seen), NEXT (closed for the current job; the beats of the prepared next
// job, which uses the stream, are stored behind it), NEXT_DONE (the next job's last beat
// seen too). For the current job, avail only counts beats before the next job's first.
// err pulses when a beat of the current job with an error response is taken; for a beat of
// the next job (state NEXT) it pulses in the cycle after that job's start.
// Latency: a beat taken in cycle t is readable and counted in avail in t: mem forwards it from
// rd_data into its (free) slot, so it can leave in the cycle it arrives; stored from t+1.
// Handshake: rd_ready is a register: OPEN with a free slot, or DRAIN. avail and mem depend on
// rd_valid and rd_data (registers of the read engine's output), never on a ready.
module ers_rc_ring #(
    parameter int P = 16,
    parameter int NR = 4,
    parameter int AW = 12,
    parameter int BASE_LSB = 0,  // lowest bit of base that the read-out uses
    localparam int LP = $clog2(P),
    localparam int L8P = LP + 3,
    localparam int RBW = L8P + $clog2(NR)
) (
    input logic clk,
    input logic rst,
    // read stream
    input logic rd_valid,
    output logic rd_ready,
    input logic [8*P-1:0] rd_data,
    input logic [1:0] rd_resp,
    input logic rd_last,
    // job start: the job's first byte is at byte offset of the next beat
    input logic start,
    input logic use_job,
    input logic pre_open,  // the prepared next job uses the stream
    input logic [LP-1:0] offset,
    input logic [AW-1:0] pad_bits,  // bits of the front pad lanes
    input logic [AW-1:0] db0m1,  // data bits of a codeword's first beat, minus one
    // per-job constants, stable for the job
    input logic [AW-1:0] step,  // bits of a full beat of lanes
    input logic [AW-1:0] stride,  // bits of a stored codeword (whole bytes)
    input logic [AW-1:0] stride_pad,  // stride - pad_bits
    input logic [AW-1:0] stride_db0m1,  // stride + db0m1
    // beat advance: adv_cw when the beat that leaves ends its codeword
    input logic adv,
    input logic adv_cw,
    input logic [AW-1:0] dbits_next,  // data bits of the next beat (same codeword)
    input logic drain,
    // status and read-out
    output logic avail,
    output logic closed,
    output logic err,
    output logic [NR-1:0][8*P-1:0] mem,
    output logic [RBW-1:BASE_LSB] base
);
  import ers_pkg::*;

  localparam int WCW = AW - L8P;  // beat counter width

  if ((1 << LP) != P) begin : g_bad_param0
    $fatal(1, "ers_rc_ring: P must be a power of two");
  end
  if (NR < 2 || NR > 4 || (NR & (NR - 1)) != 0) begin : g_bad_param1
    $fatal(1, "ers_rc_ring: NR must be 2 or 4");
  end
  if (WCW < $clog2(NR) + 3) begin : g_bad_param2
    $fatal(1, "ers_rc_ring: AW too small for the ring");
  end

  typedef enum logic [2:0] {
    RG_IDLE,
    RG_OPEN,
    RG_DRAIN,
    RG_CLOSED,
    RG_NEXT,
    RG_NEXT_DONE
  } ring_state_e;

  ring_state_e st_q;
  ring_state_e st_d;
  logic [WCW-1:0] wr_cnt_q;  // beats written (modulo 2^WCW)
  logic [WCW-1:0] wr_cnt_d;
  logic [WCW-1:0] nj_q;  // beat index of the next job's first beat (states NEXT, NEXT_DONE)
  logic [WCW-1:0] nj_d;
  logic [WCW-1:0] lim;  // beats of the current job written so far
  logic ahead;  // beats of the next job are held
  logic cur_use_q;  // the current job uses the stream: its addresses advance
  logic bad_beat;  // the beat taken has an error response
  logic nerr_q;  // a beat of the next job had an error response
  logic serr_q;  // report nerr_q after the start
  logic [AW-1:0] cws_q;  // first bit of the current codeword
  logic [AW-1:0] dstart_q;
  logic [AW-1:0] base_q;
  logic [AW-1:0] endm1_q;
  logic [AW-1:0] cws_d;
  logic [AW-1:0] dstart_d;
  logic [AW-1:0] base_d;
  logic [AW-1:0] endm1_d;
  logic [AW-1:0] j0;
  logic [AW-1:0] next_cws;
  logic take;  // a beat is taken
  logic store;  // the taken beat is stored
  logic ready_d;
  logic [WCW-1:0] need_gap;
  logic fwd;  // the beat stored in this cycle counts for the current job
  logic [NR-1:0][8*P-1:0] mem_q;

  assign take = rd_valid && rd_ready;
  assign ahead = (st_q == RG_NEXT) || (st_q == RG_NEXT_DONE);
  assign store = take && ((st_q == RG_OPEN) || (st_q == RG_NEXT));
  assign j0 = {ahead ? nj_q : wr_cnt_q, offset, 3'b000};
  assign next_cws = cws_q + stride;

  // ---------------------------------------------------------------- stream state
  always_comb begin
    st_d = st_q;
    nj_d = nj_q;
    if (start) begin
      if (!use_job) st_d = RG_IDLE;
      else if (st_q == RG_NEXT_DONE || (st_q == RG_NEXT && take && rd_last)) st_d = RG_CLOSED;
      else st_d = RG_OPEN;
    end else if (take && rd_last) begin
      if (st_q == RG_NEXT) st_d = RG_NEXT_DONE;
      else if (pre_open) st_d = RG_NEXT;
      else st_d = RG_CLOSED;
      if (st_q != RG_NEXT) nj_d = wr_cnt_d;
    end else if ((st_q == RG_CLOSED || st_q == RG_IDLE) && pre_open) begin
      st_d = RG_NEXT;
      nj_d = wr_cnt_q;
    end else if (drain && st_q == RG_OPEN) begin
      st_d = RG_DRAIN;
    end
  end

  assign wr_cnt_d = wr_cnt_q + WCW'(store);

  // ---------------------------------------------------------------- address tracker
  logic [AW-1:0] dstart_adv;  // data start after a beat within the codeword

  assign dstart_adv = endm1_q + AW'(1);

  always_comb begin
    cws_d = cws_q;
    dstart_d = dstart_q;
    base_d = base_q;
    endm1_d = endm1_q;
    if (start) begin
      cws_d = j0;
      dstart_d = j0;
      base_d = j0 - pad_bits;
      endm1_d = j0 + db0m1;
    end else if (adv && cur_use_q && adv_cw) begin
      cws_d = next_cws;
      dstart_d = next_cws;
      base_d = cws_q + stride_pad;
      endm1_d = cws_q + stride_db0m1;
    end else if (adv && cur_use_q) begin
      dstart_d = dstart_adv;
      base_d   = base_q + step;
      endm1_d  = endm1_q + dbits_next;
    end
  end

  // Occupancy after this cycle: beats written minus the slot index of the next data bit. The
  // data start never passes the written beats (a beat leaves only when its data is present),
  // so the difference is 0..NR. adv arrives late (it depends on every stream's avail, so on
  // the read data valid of this cycle): the free-slot test is made for each of the four values
  // that the data start can take, and adv only selects among the results.
  logic [WCW-1:0] occ_start;
  logic [WCW-1:0] occ_cw;
  logic [WCW-1:0] occ_adv;
  logic [WCW-1:0] occ_hold;
  logic room_d;  // a slot is free after this cycle

  assign occ_start = wr_cnt_d - j0[AW-1:L8P];
  assign occ_cw    = wr_cnt_d - next_cws[AW-1:L8P];
  assign occ_adv   = wr_cnt_d - dstart_adv[AW-1:L8P];
  assign occ_hold  = wr_cnt_d - dstart_q[AW-1:L8P];

  always_comb begin
    if (start) room_d = (occ_start < WCW'(NR));
    else if (adv && cur_use_q && adv_cw) room_d = (occ_cw < WCW'(NR));
    else if (adv && cur_use_q) room_d = (occ_adv < WCW'(NR));
    else room_d = (occ_hold < WCW'(NR));
  end

  always_comb begin
    unique case (st_d)
      RG_OPEN, RG_NEXT: ready_d = room_d;
      RG_DRAIN: ready_d = 1'b1;
      default: ready_d = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      st_q <= RG_IDLE;
      wr_cnt_q <= '0;
      nj_q <= '0;
      cur_use_q <= 1'b0;
      rd_ready <= 1'b0;
      cws_q <= '0;
      dstart_q <= '0;
      base_q <= '0;
      endm1_q <= '0;
    end else begin
      st_q <= st_d;
      wr_cnt_q <= wr_cnt_d;
      nj_q <= nj_d;
      if (start) cur_use_q <= use_job;
      rd_ready <= ready_d;
      cws_q <= cws_d;
      dstart_q <= dstart_d;
      base_q <= base_d;
      endm1_q <= endm1_d;
    end
  end

  // ---------------------------------------------------------------- storage
  always_ff @(posedge clk) begin
    if (store) mem_q[wr_cnt_q[$clog2(NR)-1:0]] <= rd_data;
  end

  // The beat being stored is read from the stream in this cycle.
  always_comb begin
    mem = mem_q;
    if (store) mem[wr_cnt_q[$clog2(NR)-1:0]] = rd_data;
  end

  // ---------------------------------------------------------------- status
  // The beat holding the last data bit has been written when its index is below wr_cnt, or is
  // being stored in this cycle when it equals wr_cnt (current job only).
  assign lim = ahead ? nj_q : wr_cnt_q;
  assign need_gap = lim - endm1_q[AW-1:L8P];
  assign fwd = store && !ahead;
  assign avail = (!need_gap[WCW-1] && (need_gap != '0)) || (fwd && (need_gap == '0));
  assign closed = (st_q == RG_CLOSED) || (st_q == RG_IDLE) || ahead;
  assign bad_beat = take && (rd_resp != AXI_RESP_OKAY);
  assign err = (bad_beat && !ahead) || serr_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      nerr_q <= 1'b0;
      serr_q <= 1'b0;
    end else begin
      serr_q <= start && (nerr_q || (bad_beat && ahead));
      if (start) nerr_q <= 1'b0;
      else if (bad_beat && ahead) nerr_q <= 1'b1;
    end
  end
  assign base = base_q[RBW-1:BASE_LSB];
endmodule
