// ers_dm_wr_chan: one channel of the write engine: command FIFO, byte realigner, burst buffer.
// The channel's dense byte stream (full beats but the last of a command) is rotated to the
// destination's byte offset and written, one bus beat per cycle with its WSTRB, into a burst
// buffer (1R1W RAM of BUF_DEPTH beats). Bursts are cut from the command as the AXI engine will
// issue them (at most MAX_BURST beats, no 4 KB crossing); a burst is offered to the AW arbiter
// only once all its beats are buffered, so W never waits for this channel after its AW.
// Failed job (KILL channels only): the incomplete burst is taken back from the buffer, the
// rest of the command's bytes are drained up to the stream's last beat, and a marker closes
// the command (the arbiter drops the command's buffered bursts and still reports its wrdone).
// A stream may close a command with an empty last beat after its final bytes: it is drained.
// Latency: a command starts one cycle after it reaches the FIFO head; a byte beat is in the
// buffer one cycle after its handshake. Throughput: one beat per cycle while space remains.
module ers_dm_wr_chan #(
    parameter int DW = 128,  // AXI data width
    parameter int BUF_DEPTH = 32,  // burst buffer beats, a power of two, >= MAX_BURST
    parameter int MAX_BURST = 16,  // longest burst of this channel
    parameter bit KILL = 1'b1,  // commands of failed jobs are dropped
    localparam int BW = DW / 8,
    localparam int BUF_AW = $clog2(BUF_DEPTH),
    localparam int PW = BUF_AW + 1
) (
    input logic clk,
    input logic rst,
    // write commands and their byte stream
    ers_wrcmd_if.dst cmd,
    ers_wrdata_if.dst stream,
    // failed job slots (queue manager)
    input logic [ers_pkg::N_JOBS-1:0] failed,
    // buffered bursts, to the AW arbiter
    output logic bq_valid,
    input logic bq_ready,
    output logic [ers_pkg::ADDR_W-1:0] bq_addr,
    output logic [4:0] bq_blen,
    output logic [ers_pkg::JOB_W-1:0] bq_slot,
    output logic bq_cmd_last,  // last burst of its command
    output logic bq_marker,  // no data: closes a dropped command
    // buffer read side (W engine): one beat per rd_beat, or skip a dropped burst
    input logic rd_beat,
    input logic skip,
    input logic [4:0] skip_blen,
    output logic [DW+BW-1:0] rd_data  // {WSTRB, WDATA}, one cycle after rd_beat
);
  import ers_pkg::*;

  localparam int BEAT_LG = $clog2(BW);
  localparam int REM_W = LEN_W - BEAT_LG + 1;
  localparam int PB_W = 12 - BEAT_LG;
  localparam int CMD_W = ADDR_W + LEN_W + JOB_W;
  localparam int BQ_W = ADDR_W + 5 + JOB_W + 2;

  if ((8 << BEAT_LG) != DW || DW < 32) begin : g_bad_param0
    $fatal(1, "ers_dm_wr_chan: DW must be a power of two of at least 32");
  end
  if ((1 << BUF_AW) != BUF_DEPTH || BUF_DEPTH < MAX_BURST) begin : g_bad_param1
    $fatal(1, "ers_dm_wr_chan: BUF_DEPTH must be a power of two of at least MAX_BURST");
  end
  if (stream.DW != DW) begin : g_bad_param2
    $fatal(1, "ers_dm_wr_chan: byte stream must be DW wide");
  end

  typedef enum logic [1:0] {
    ST_IDLE,   // waiting for a command
    ST_RUN,    // realigning the command's bytes into the buffer
    ST_DRAIN,  // discarding the command's remaining stream beats up to its last
    ST_MARK    // failed job: queuing the marker that closes the command
  } st_e;

  st_e st_q;

  // ---------------------------------------------------------------- command FIFO
  logic c_valid;
  logic c_pop;
  logic [CMD_W-1:0] c_data;
  logic [ADDR_W-1:0] c_addr;
  logic [LEN_W-1:0] c_len;
  logic [JOB_W-1:0] c_slot;
  logic [1:0] c_count_unused;

  ers_fifo #(
      .W    (CMD_W),
      .DEPTH(2)
  ) u_cmd (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(cmd.valid),
      .wr_ready(cmd.ready),
      .wr_data ({cmd.addr, cmd.len, cmd.slot}),
      .rd_valid(c_valid),
      .rd_ready(c_pop),
      .rd_data (c_data),
      .count   (c_count_unused)
  );

  assign {c_addr, c_len, c_slot} = c_data;
  assign c_pop = (st_q == ST_IDLE) && c_valid;

  // ---------------------------------------------------------------- command state
  logic [BEAT_LG-1:0] off_q;  // destination byte offset in the first beat
  logic [JOB_W-1:0] slot_q;
  logic [ADDR_W-BEAT_LG-1:0] addr_q;  // start of the current burst, in beats
  logic [REM_W-1:0] rem_q;  // beats of the command from the current burst on
  logic [4:0] bcnt_q;  // beats of the current burst written
  logic first_q;  // next beat is the command's first
  logic in_done_q;  // the stream's last beat of the command was taken
  logic [DW-1:0] prev_q;  // previous input beat, rotated
  logic [BW-1:0] prev_mask_q;  // its delivered bytes, rotated
  logic [PW-1:0] wp_q;
  logic [PW-1:0] bwp_q;  // write pointer at the start of the current burst
  logic [PW-1:0] rp_q;
  logic [PW-1:0] count;  // beats in the buffer
  logic [PW-1:0] skip_pw;

  logic [4:0] blen;
  logic [PB_W-1:0] next_page_beat;
  logic page_carry;
  logic [REM_W-1:0] load_beats;  // beats of the command
  logic [BEAT_LG-1:0] load_lo_unused;  // low bits of the sum: not needed
  logic [LEN_W:0] load_off;  // byte offset in the first beat, widened

  ers_dm_burst #(
      .BEAT_LG  (BEAT_LG),
      .MAX_BURST(MAX_BURST),
      .REM_W    (REM_W)
  ) u_burst (
      .page_beat     (addr_q[PB_W-1:0]),
      .rem           (rem_q),
      .blen          (blen),
      .next_page_beat(next_page_beat),
      .page_carry    (page_carry)
  );

  assign load_off = {{(LEN_W + 1 - BEAT_LG) {1'b0}}, c_addr[BEAT_LG-1:0]};
  assign {load_beats, load_lo_unused} = load_off + {1'b0, c_len} + (LEN_W + 1)'(BW - 1);

  // ---------------------------------------------------------------- beat datapath
  logic bq_space;
  logic can_write;
  logic kill_now;
  logic go;  // an output beat is written
  logic consume;  // with go: an input beat is taken
  logic tail_open;  // the command's bytes are written, its stream's last beat is still to come
  logic mark_q;  // DRAIN was entered by a kill
  logic burst_end;
  logic last_burst;
  logic [DW-1:0] rot;
  logic [BW-1:0] in_mask;  // delivered bytes of the input beat (all but on its last beat)
  logic [BW-1:0] rot_mask;
  logic [BW-1:0] lo_lanes;  // lanes below the offset: from the previous input beat
  logic [BW-1:0] strb;
  logic [DW-1:0] beat;

  // Skipped bursts are at most BUF_DEPTH beats long: their length fits the pointer width.
  if (PW >= 5) begin : g_skip_wide
    assign skip_pw = PW'(skip_blen);
  end else begin : g_skip_narrow
    logic [4:PW] skip_hi_unused;
    assign skip_pw        = skip_blen[PW-1:0];
    assign skip_hi_unused = skip_blen[4:PW];
  end

  assign count      = wp_q - rp_q;
  assign can_write  = (count != PW'(BUF_DEPTH)) && bq_space;
  assign kill_now   = KILL && failed[slot_q];
  assign burst_end  = (bcnt_q == blen - 5'd1);
  assign last_burst = (rem_q == REM_W'(blen));

  assign go         = (st_q == ST_RUN) && !kill_now && can_write && (in_done_q || stream.valid);
  assign consume    = go && !in_done_q;
  assign tail_open  = !in_done_q && !(consume && stream.last);

  always_comb begin
    stream.ready = 1'b0;
    if (st_q == ST_RUN) stream.ready = !kill_now && can_write && !in_done_q;
    if (st_q == ST_DRAIN) stream.ready = 1'b1;
  end

  // Byte rotation left by the offset: input byte i goes to lane (i + off) mod BW.
  function automatic logic [DW-1:0] rotl_bytes(input logic [DW-1:0] d, input logic [BEAT_LG-1:0] n);
    logic [DW-1:0] r;
    r = d;
    for (int i = 0; i < BEAT_LG; i++) begin
      if (n[i]) r = (r << (8 << i)) | (r >> (DW - (8 << i)));
    end
    return r;
  endfunction

  function automatic logic [BW-1:0] rotl_lanes(input logic [BW-1:0] m, input logic [BEAT_LG-1:0] n);
    logic [BW-1:0] r;
    r = m;
    for (int i = 0; i < BEAT_LG; i++) begin
      if (n[i]) r = (r << (1 << i)) | (r >> (BW - (1 << i)));
    end
    return r;
  endfunction

  function automatic logic [DW-1:0] lanes_to_bits(input logic [BW-1:0] m);
    logic [DW-1:0] b;
    for (int i = 0; i < BW; i++) b[8*i+:8] = {8{m[i]}};
    return b;
  endfunction

  // WSTRB follows the bytes delivered: a flush beat (after the stream's last beat) holds only
  // the previous beat's upper bytes, the command's first beat nothing below the offset.
  always_comb begin
    for (int i = 0; i < BW; i++) begin
      lo_lanes[i] = (BEAT_LG'(i) < off_q);
      in_mask[i]  = !stream.last || ((BEAT_LG + 1)'(i) < stream.nbytes);
    end
  end

  assign rot = in_done_q ? '0 : rotl_bytes(stream.data, off_q);
  assign rot_mask = in_done_q ? '0 : rotl_lanes(in_mask, off_q);
  assign strb = (lo_lanes & (first_q ? '0 : prev_mask_q)) | (~lo_lanes & rot_mask);
  assign beat = ((prev_q & lanes_to_bits(
      lo_lanes
  )) | (rot & ~lanes_to_bits(
      lo_lanes
  ))) & lanes_to_bits(
      strb
  );

  // ---------------------------------------------------------------- state machine
  always_ff @(posedge clk) begin
    if (rst) begin
      st_q <= ST_IDLE;
    end else begin
      case (st_q)
        ST_IDLE:  if (c_valid) st_q <= ST_RUN;
        ST_RUN: begin
          if (kill_now) st_q <= in_done_q ? ST_MARK : ST_DRAIN;
          else if (go && burst_end && last_burst) st_q <= tail_open ? ST_DRAIN : ST_IDLE;
        end
        ST_DRAIN: if (stream.valid && stream.last) st_q <= mark_q ? ST_MARK : ST_IDLE;
        default:  if (bq_space) st_q <= ST_IDLE;
      endcase
    end
  end

  // DRAIN after a kill ends with a marker; DRAIN after the command's last beat (the stream may
  // close a command with an empty last beat) only takes that beat.
  always_ff @(posedge clk) begin
    if (st_q == ST_RUN) mark_q <= kill_now;
  end

  // Buffer pointers; a kill takes the incomplete burst back (its beats were never offered).
  always_ff @(posedge clk) begin
    if (rst) begin
      wp_q <= '0;
      rp_q <= '0;
    end else begin
      if (st_q == ST_RUN && kill_now) wp_q <= bwp_q;
      else if (go) wp_q <= wp_q + PW'(1);
      rp_q <= rp_q + PW'(rd_beat) + (skip ? skip_pw : '0);
    end
  end

  // Command registers: loaded at the start, advanced per beat and per burst.
  always_ff @(posedge clk) begin
    if (c_pop) begin
      off_q     <= c_addr[BEAT_LG-1:0];
      slot_q    <= c_slot;
      addr_q    <= c_addr[ADDR_W-1:BEAT_LG];
      rem_q     <= load_beats;
      bcnt_q    <= '0;
      first_q   <= 1'b1;
      in_done_q <= 1'b0;
      bwp_q     <= wp_q;
    end else begin
      if (go) begin
        first_q <= 1'b0;
        bcnt_q  <= burst_end ? 5'd0 : bcnt_q + 5'd1;
        if (burst_end) begin
          addr_q[PB_W-1:0] <= next_page_beat;
          if (page_carry) begin
            addr_q[ADDR_W-BEAT_LG-1:PB_W] <= addr_q[ADDR_W-BEAT_LG-1:PB_W] + (ADDR_W - 12)'(1);
          end
          rem_q <= rem_q - REM_W'(blen);
          bwp_q <= wp_q + PW'(1);
        end
      end
      if (stream.valid && stream.ready && stream.last) in_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      prev_q      <= rot;
      prev_mask_q <= rot_mask;
    end
  end

  // ---------------------------------------------------------------- buffer RAM
  ers_ram_1r1w #(
      .W    (DW + BW),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk    (clk),
      .wr_en  (go),
      .wr_addr(wp_q[BUF_AW-1:0]),
      .wr_data({strb, beat}),
      .rd_en  (rd_beat),
      .rd_addr(rp_q[BUF_AW-1:0]),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------- burst queue
  logic bq_push;
  logic bq_push_marker;
  logic [BQ_W-1:0] bq_rdata;
  logic [1:0] bq_count_unused;

  assign bq_push_marker = (st_q == ST_MARK) && bq_space;
  assign bq_push        = (go && burst_end) || bq_push_marker;

  ers_fifo #(
      .W    (BQ_W),
      .DEPTH(2)
  ) u_bq (
      .clk(clk),
      .rst(rst),
      .wr_valid(bq_push),
      .wr_ready(bq_space),
      .wr_data({
        addr_q, {BEAT_LG{1'b0}}, blen, slot_q, last_burst || bq_push_marker, bq_push_marker
      }),
      .rd_valid(bq_valid),
      .rd_ready(bq_ready),
      .rd_data(bq_rdata),
      .count(bq_count_unused)
  );

  assign {bq_addr, bq_blen, bq_slot, bq_cmd_last, bq_marker} = bq_rdata;
endmodule
