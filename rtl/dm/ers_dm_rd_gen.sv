// ers_dm_rd_gen: burst generator of one read stream.
// Takes the stream's read commands (byte address, byte length, job slot) from its command FIFO
// and presents one burst at a time: bus-aligned address, length (at most 16 beats, never across
// 4 KB), first (no burst of the command taken yet) and last (the burst ends the command). The
// scheduler takes the burst with take; take with cut ends the command early (failed job).
// The beats of a command cover the bus-aligned range from addr rounded down to addr+len; bytes
// gives the command's bytes inside the presented burst (its beats less the bytes before addr in
// the first beat and after addr+len in the last).
// Latency: a command at the FIFO head is presented in the next cycle; the next command is
// loaded in the cycle the previous one ends, so bursts follow back to back.
// CL_W: bits of the command length kept by the stream (every command is below 2^CL_W bytes).
module ers_dm_rd_gen #(
    parameter int BEAT_LG = 4,  // log2 of bytes per beat
    parameter int CL_W = ers_pkg::LEN_W,  // command length bits
    localparam int REM_W = CL_W - BEAT_LG + 1,
    localparam int PB_W = 12 - BEAT_LG
) (
    input  logic                               clk,
    input  logic                               rst,
    // command FIFO head
    input  logic                               cmd_valid,
    output logic                               cmd_pop,
    input  logic [        ers_pkg::ADDR_W-1:0] cmd_addr,
    input  logic [                   CL_W-1:0] cmd_len,
    input  logic [         ers_pkg::JOB_W-1:0] cmd_slot,
    // burst presented to the scheduler
    output logic                               valid,
    output logic [ers_pkg::ADDR_W-BEAT_LG-1:0] addr,       // burst address bits 63:BEAT_LG
    output logic [                        4:0] blen,       // beats, 1..16
    output logic                               first,      // first burst of the command
    output logic                               last,       // last burst of the command
    output logic [         ers_pkg::JOB_W-1:0] slot,
    output logic [                BEAT_LG+4:0] bytes,      // command bytes in the burst
    input  logic                               take,       // the burst is issued or cut
    input  logic                               cut,        // with take: end the command now
    // the command has ended (last burst taken, or cut)
    output logic                               done
);
  import ers_pkg::*;

  localparam int BW = 1 << BEAT_LG;  // bytes per beat
  localparam int UA_W = ADDR_W - 12;  // address bits above the page

  logic [REM_W-1:0] rem_q;  // beats left in the command, including this burst
  logic [PB_W-1:0] next_page_beat;
  logic page_carry;
  logic [REM_W-1:0] load_beats;  // beats of the command
  logic [BEAT_LG-1:0] load_lo_unused;  // low bits of the sum: not needed
  logic [CL_W:0] load_off;  // byte offset in the first beat, widened
  logic [BEAT_LG-1:0] load_end_lo;  // byte offset of addr+len in its beat
  logic [BEAT_LG-1:0] off_q;  // bytes before the command in its first beat
  logic [BEAT_LG-1:0] tail_q;  // bytes after the command in its last beat
  logic [BEAT_LG+4:0] head_cut;
  logic [BEAT_LG+4:0] tail_cut;
  logic load;

  ers_dm_burst #(
      .BEAT_LG  (BEAT_LG),
      .MAX_BURST(AXI_MAX_BURST),
      .REM_W    (REM_W)
  ) u_burst (
      .page_beat     (addr[PB_W-1:0]),
      .rem           (rem_q),
      .blen          (blen),
      .next_page_beat(next_page_beat),
      .page_carry    (page_carry)
  );

  assign last = (rem_q == REM_W'(blen));
  assign done = take && (cut || last);
  assign load = cmd_valid && (!valid || done);
  assign cmd_pop = load;

  // Beats of the command: the offset inside the first beat plus the length, rounded up.
  assign load_off = {{(CL_W + 1 - BEAT_LG) {1'b0}}, cmd_addr[BEAT_LG-1:0]};
  assign {load_beats, load_lo_unused} = load_off + {1'b0, cmd_len} + (CL_W + 1)'(BW - 1);
  assign load_end_lo = cmd_addr[BEAT_LG-1:0] + cmd_len[BEAT_LG-1:0];

  // Command bytes of the presented burst: its beats, less the head of the first beat and the tail
  // of the last (the read pacing counts these).
  assign head_cut = first ? (BEAT_LG + 5)'(off_q) : '0;
  assign tail_cut = last ? (BEAT_LG + 5)'(tail_q) : '0;
  assign bytes = {blen, {BEAT_LG{1'b0}}} - head_cut - tail_cut;

  if (BEAT_LG < 2 || BEAT_LG > 7) begin : g_bad_param0
    $fatal(1, "ers_dm_rd_gen: bus width must be 32 to 1024 bits");
  end
  if (CL_W > LEN_W || REM_W < 5) begin : g_bad_param1
    $fatal(1, "ers_dm_rd_gen: CL_W must be at most LEN_W and cover 16 beats");
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= 1'b0;
    end else if (load) begin
      valid <= 1'b1;
    end else if (done) begin
      valid <= 1'b0;
    end
  end

  // Command registers: loaded from the FIFO head, advanced by each taken burst.
  always_ff @(posedge clk) begin
    if (load) begin
      addr   <= cmd_addr[ADDR_W-1:BEAT_LG];
      rem_q  <= load_beats;
      first  <= 1'b1;
      slot   <= cmd_slot;
      off_q  <= cmd_addr[BEAT_LG-1:0];
      tail_q <= BEAT_LG'(0) - load_end_lo;
    end else if (take) begin
      addr[PB_W-1:0] <= next_page_beat;
      if (page_carry) addr[ADDR_W-BEAT_LG-1:PB_W] <= addr[ADDR_W-BEAT_LG-1:PB_W] + UA_W'(1);
      rem_q <= rem_q - REM_W'(blen);
      first <= 1'b0;
    end
  end
endmodule
