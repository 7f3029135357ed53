// ers_dm_wr_chan: one channel of the write engine: command FIFO, realigner, burst buffer, issuer.
// Writer: the dense byte stream (full beats but the last of a command) is rotated to the
// destination's byte offset and written with its WSTRB into a burst buffer (1R1W RAM of
// BUF_DEPTH beats), one beat per input beat; a closing beat holds the bytes past the last input
// beat; an empty beat that closes the stream after the command's bytes is taken without a write.
// Issuer: cuts bursts (at most MAX_BURST beats, no 4 KB crossing) and queues each for the AW
// arbiter once all its beats are guaranteed: written, or (PROMISE) covered by bytes that the
// producer has promised, which reach the channel without waiting for the AXI write side. A burst
// below the limit goes once MIN_BURST beats are guaranteed, or at the end of the command. So W
// never waits for data that depend on W, and AW may run ahead of the data.
// Failed job (KILL): no more bursts (a queued one goes, its written beats kept); issued beats
// not yet written are written as zero beats, written beats beyond the issued and queued ones are
// taken back, the stream is drained, and a marker closes the command if its last burst was not.
// ONE_BURST: each command is one burst, its address never advanced. KILL, PROMISE and ONE_BURST
// select their logic at elaboration. CL_W: command length bits kept (commands below 2^CL_W B).
// Latency: a command starts one cycle after it reaches the FIFO head; a beat is in the buffer
// one cycle after its handshake (offered to the W engine then when the buffer is empty); a burst
// is offered to the AW arbiter the cycle after its beats are guaranteed. Throughput: one beat a
// cycle, one burst per two cycles; one idle cycle between commands. Handshakes: valid/ready.
// Parity: rd_perr flags a failing word of rd_data (rd_data's timing); rd_addr is its word.
module ers_dm_wr_chan #(
    parameter int DW = 128,  // AXI data width
    parameter int BUF_DEPTH = 32,  // burst buffer beats, a power of two, >= MAX_BURST
    parameter int MAX_BURST = 16,  // longest burst of this channel
    parameter int MIN_BURST = 8,  // shortest burst issued before the end of a command
    parameter bit KILL = 1'b1,  // commands of failed jobs are cut
    parameter bit PROMISE = 1'b0,  // the producer promises bytes ahead of the stream
    parameter bit ONE_BURST = 1'b0,  // every command is one burst of at most MAX_BURST beats,
                                     // not crossing 4 KB (a guarantee of the producer)
    parameter int CL_W = ers_pkg::LEN_W,  // command length bits
    parameter ers_pkg::par_ram_e PAR_ID = ers_pkg::PAR_WBUF_DATA,  // RAM number of the buffer
    localparam int BW = DW / 8,
    localparam int BUF_AW = $clog2(BUF_DEPTH),
    localparam int PW = BUF_AW + 1
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    // write commands and their byte stream
    ers_wrcmd_if.dst cmd,
    ers_wrdata_if.dst stream,
    // failed job slots (queue manager)
    input logic [ers_pkg::N_JOBS-1:0] failed,
    // promised stream bytes (PROMISE only; in stream order, ahead of the bytes themselves)
    input logic prom_valid,
    input logic [ers_pkg::CWB_W-1:0] prom_bytes,
    // queued bursts, to the AW arbiter
    output logic bq_valid,
    input logic bq_ready,
    output logic [ers_pkg::ADDR_W-1:0] bq_addr,
    output logic [4:0] bq_blen,
    output logic [ers_pkg::JOB_W-1:0] bq_slot,
    output logic bq_cmd_last,  // last burst of its command
    output logic bq_marker,  // no data: closes a cut command
    // buffer read side (W engine): one beat per rd_beat while rd_avail, or the beat being
    // written (wr_now, wr_word) when the buffer is empty
    input logic rd_beat,
    output logic rd_avail,
    output logic wr_now,
    output logic [DW+BW-1:0] wr_word,
    output logic [DW+BW-1:0] rd_data,  // {WSTRB, WDATA}, next cycle
    output logic rd_perr,  // rd_data failed its parity
    output logic [ers_pkg::PAR_ADDR_W-1:0] rd_addr  // word read by rd_beat
);
  import ers_pkg::*;

  localparam int BEAT_LG = $clog2(BW);
  localparam int REM_W = CL_W - BEAT_LG + 1;
  localparam int PB_W = 12 - BEAT_LG;
  localparam int UA_W = ADDR_W - 12;
  localparam int CMD_W = ADDR_W + CL_W + JOB_W;
  localparam int PEND_W = CWB_W + 3;  // promised bytes not yet taken: about one codeword
  localparam int LAG_W = 12;  // issued minus written beats, two's complement
  localparam int LAG_LIMIT = 1 << (LAG_W - 2);
  localparam int MIN_B = (MIN_BURST < MAX_BURST) ? MIN_BURST : MAX_BURST;
  localparam int BUF_NG = (DW + BW + PAR_GRAIN - 1) / PAR_GRAIN;  // parity bytes of a word

  if ((8 << BEAT_LG) != DW || DW < 32) begin : g_bad_param0
    $fatal(1, "ers_dm_wr_chan: DW must be a power of two of at least 32");
  end
  if ((1 << BUF_AW) != BUF_DEPTH || BUF_DEPTH < MAX_BURST) begin : g_bad_param1
    $fatal(1, "ers_dm_wr_chan: BUF_DEPTH must be a power of two of at least MAX_BURST");
  end
  if (MAX_BURST < 1 || MAX_BURST > AXI_MAX_BURST || MIN_BURST < 1) begin : g_bad_param2
    $fatal(1, "ers_dm_wr_chan: MAX_BURST must be 1..16 and MIN_BURST at least 1");
  end
  if (stream.DW != DW) begin : g_bad_param3
    $fatal(1, "ers_dm_wr_chan: byte stream must be DW wide");
  end
  if (ONE_BURST && MIN_BURST < MAX_BURST) begin : g_bad_param4
    $fatal(1, "ers_dm_wr_chan: ONE_BURST needs MIN_BURST >= MAX_BURST (no partial bursts)");
  end
  if (BUF_AW > PAR_ADDR_W) begin : g_bad_param6
    $fatal(1, "ers_dm_wr_chan: buffer word address wider than a parity report's address");
  end
  if (CL_W > LEN_W || REM_W < 5 || (PROMISE && CL_W <= PEND_W)) begin : g_bad_param5
    $fatal(1, "ers_dm_wr_chan: CL_W must be at most LEN_W, cover 16 beats and the promises");
  end

  typedef enum logic [1:0] {
    ST_IDLE,  // no command
    ST_RUN,   // writing and issuing the command
    ST_KILL,  // failed job: zero beats for the issued bursts, stream drained
    ST_MARK   // failed job: queuing the marker that closes the command
  } st_e;

  st_e               st_q;
  st_e               st_n;

  // ---------------------------------------------------------------- command FIFO
  logic              c_valid;
  logic              c_pop;
  logic [ CMD_W-1:0] c_data;
  logic [ADDR_W-1:0] c_addr;
  logic [  CL_W-1:0] c_len;
  logic [ JOB_W-1:0] c_slot;
  logic [       1:0] c_count_unused;

  ers_fifo #(
      .W    (CMD_W),
      .DEPTH(2)
  ) u_cmd (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(cmd.valid),
      .wr_ready(cmd.ready),
      .wr_data ({cmd.addr, cmd.len[CL_W-1:0], cmd.slot}),
      .rd_valid(c_valid),
      .rd_ready(c_pop),
      .rd_data (c_data),
      .count   (c_count_unused)
  );

  assign {c_addr, c_len, c_slot} = c_data;
  if (CL_W < LEN_W) begin : g_len_hi
    logic len_hi_unused;  // length bits above CL_W: zero (the producer's lengths)
    assign len_hi_unused = ^cmd.len[LEN_W-1:CL_W];
  end

  // ---------------------------------------------------------------- command state
  logic        [BEAT_LG-1:0] off_q;  // destination byte offset in the first beat
  logic        [  JOB_W-1:0] slot_q;
  logic        [  REM_W-1:0] wleft_q;  // output beats still to write
  logic        [  REM_W-1:0] ileft_q;  // output beats still to issue
  logic        [   CL_W-1:0] bl_q;  // stream bytes of the command still to come
  logic                      in_done_q;  // the stream's last beat of the command is taken
  logic        [ PEND_W-1:0] pend_q;  // promised stream bytes not yet taken
  logic signed [  LAG_W-1:0] lag_q;  // beats issued minus beats written
  logic        [     PW-1:0] wp_q;
  logic        [     PW-1:0] rp_q;
  logic        [     PW-1:0] count;  // beats in the buffer
  logic        [  REM_W-1:0] load_beats;  // output beats of the command
  logic        [BEAT_LG-1:0] load_lo_unused;  // low bits of the sum: not needed
  logic        [     CL_W:0] load_off;  // byte offset in the first beat, widened
  logic                      kill_now;
  logic                      run;
  logic                      src_done;  // no more bytes of the command will come
  logic                      cmd_end;

  assign load_off                     = {{(CL_W + 1 - BEAT_LG) {1'b0}}, c_addr[BEAT_LG-1:0]};
  assign {load_beats, load_lo_unused} = load_off + {1'b0, c_len} + (CL_W + 1)'(BW - 1);

  assign count                        = wp_q - rp_q;
  assign rd_avail                     = (count != '0);
  assign run                          = (st_q == ST_RUN) && !kill_now;
  assign src_done                     = in_done_q || (bl_q == '0);

  // ---------------------------------------------------------------- writer
  logic          can_write;
  logic          w_need;
  logic          wr_in;  // writes a beat that takes an input beat
  logic          wr_close;  // writes a closing beat (no input bytes)
  logic          wr_kill;  // writes a zero beat of an issued burst
  logic          drain;  // failed job: the rest of the stream is taken without a write
  logic          go;
  logic          consume;
  logic [DW-1:0] rot;
  logic [BW-1:0] in_mask;  // delivered bytes of the input beat
  logic [BW-1:0] rot_mask;
  logic [BW-1:0] lo_lanes;  // lanes below the offset: from the previous beat
  logic [BW-1:0] cur_mask;
  logic [BW-1:0] strb;
  logic [DW-1:0] beat;
  logic [DW-1:0] prev_q;  // previous input beat, rotated
  logic [BW-1:0] prev_mask_q;  // its bytes still to be written

  assign can_write = (count != PW'(BUF_DEPTH));
  assign w_need    = (wleft_q != '0);
  assign wr_in     = run && w_need && can_write && !src_done && stream.valid;
  assign wr_close  = run && w_need && can_write && src_done;
  assign go        = wr_in || wr_close || wr_kill;
  assign wr_now    = go;
  assign wr_word   = {strb, beat};

  // Input beats are taken with a write while bytes of the command remain, and drained after.
  always_comb begin
    stream.ready = drain;
    if (run && !in_done_q) stream.ready = src_done || !w_need || can_write;
  end

  assign consume = stream.valid && stream.ready;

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

  always_comb begin
    for (int i = 0; i < BW; i++) begin
      lo_lanes[i] = (BEAT_LG'(i) < off_q);
      in_mask[i]  = ((BEAT_LG + 1)'(i) < stream.nbytes);
    end
  end

  // A beat holds the previous input beat's bytes below the offset and this input beat's bytes
  // from the offset up; WSTRB covers exactly the delivered bytes.
  assign rot = rotl_bytes(stream.data, off_q);
  assign rot_mask = rotl_lanes(in_mask, off_q);
  assign cur_mask = wr_in ? rot_mask : '0;
  assign strb = ((lo_lanes & prev_mask_q) | (~lo_lanes & cur_mask)) & {BW{!wr_kill}};
  assign beat = ((prev_q & lanes_to_bits(
      lo_lanes
  )) | (rot & ~lanes_to_bits(
      lo_lanes
  ))) & lanes_to_bits(
      strb
  );

  always_ff @(posedge clk) begin
    if (c_pop) begin
      prev_mask_q <= '0;
    end else if (wr_in) begin
      prev_q      <= rot;
      prev_mask_q <= rot_mask;
    end else if (wr_close) begin
      prev_mask_q <= '0;
    end
  end

  // ---------------------------------------------------------------- issuer
  logic        [               4:0] full;  // length of the next burst without data limit
  logic                             covered;  // every remaining beat is guaranteed
  logic signed [           LAG_W:0] g_avail;  // guaranteed beats not yet issued
  logic                             enough_full;
  logic                             enough_part;
  logic                             decide;
  logic        [               4:0] dec_blen;
  logic                             dec_last;
  logic                             iss_pend_q;  // a burst (or marker) waits for the AW arbiter
  logic                             iss_mark_q;  // the waiting entry is a marker
  logic                             iss_take;  // the arbiter takes it
  logic        [               4:0] iss_blen_q;
  logic                             iss_last_q;
  logic        [               4:0] iss_beats;  // beats of the burst taken in this cycle
  logic        [ADDR_W-BEAT_LG-1:0] addr_q;  // start of the next burst, in beats
  logic                             mark_push;

  // Output beat j is written when input beat j is taken (or, the closing beat, once the
  // command's bytes are in); every input beat but the last is full, so floor(pend / BW)
  // promised bytes guarantee as many beats beyond the written ones.
  logic signed [           LAG_W:0] full_s;
  logic signed [           LAG_W:0] min_s;
  logic signed [           LAG_W:0] lag_s;
  logic signed [           LAG_W:0] lag_limit_s;

  assign full_s      = $signed({{(LAG_W - 4) {1'b0}}, full});
  assign min_s       = (LAG_W + 1)'(MIN_B);
  assign lag_s       = (LAG_W + 1)'(lag_q);
  assign lag_limit_s = (LAG_W + 1)'(LAG_LIMIT);

  // A promise taken in this cycle counts at once (cheaply: its whole beats are added to the
  // guaranteed ones, and the command is covered when it reaches the command's end), so the burst
  // of a codeword whose beats arrive at an idle channel is queued in the cycle after its promise.
  if (PROMISE) begin : g_prom
    logic signed [ LAG_W:0] prom_beats_s;
    logic signed [ LAG_W:0] new_beats_s;
    logic        [PEND_W:0] deficit;  // command bytes not yet promised (bl_q - pend_q)
    logic                   bl_small;
    assign prom_beats_s = $signed(
        {{(LAG_W + 1 + BEAT_LG - PEND_W) {1'b0}}, pend_q[PEND_W-1:BEAT_LG]}
    );
    assign new_beats_s = prom_valid ? $signed(
        {{(LAG_W + 1 + BEAT_LG - CWB_W) {1'b0}}, prom_bytes[CWB_W-1:BEAT_LG]}
    ) : '0;
    assign bl_small = (bl_q[CL_W-1:PEND_W] == '0);
    assign deficit = {1'b0, bl_q[PEND_W-1:0]} - {1'b0, pend_q};
    assign covered = src_done || (bl_small && (deficit[PEND_W] || (deficit == '0)
                     || (prom_valid && ({{(PEND_W + 1 - CWB_W) {1'b0}}, prom_bytes} >= deficit))));
    assign g_avail = prom_beats_s + new_beats_s - lag_s;
  end else begin : g_noprom
    assign covered = src_done;
    assign g_avail = -lag_s;
  end

  assign enough_full = covered || (g_avail >= full_s);
  assign enough_part = (g_avail >= min_s);
  assign decide      = run && !iss_pend_q && (ileft_q != '0) && (lag_s < lag_limit_s)
                       && (enough_full || enough_part);
  assign dec_blen = enough_full ? full : g_avail[4:0];
  assign dec_last = enough_full && (ileft_q == REM_W'(full));

  // The decision is the queue entry: held until the arbiter takes it, the command's issue
  // state (beats left, address, lag) advancing with the take.
  assign iss_take = iss_pend_q && bq_ready;

  assign iss_beats = iss_blen_q & {5{iss_take}};

  always_ff @(posedge clk) begin
    if (rst) iss_pend_q <= 1'b0;
    else if (decide || mark_push) iss_pend_q <= 1'b1;
    else if (iss_take) iss_pend_q <= 1'b0;
  end

  // A decision and a marker never coincide (ST_RUN against ST_KILL): a marker has length 0
  // and closes its command.
  always_ff @(posedge clk) begin
    if (rst) begin
      iss_blen_q <= '0;
      iss_last_q <= 1'b0;
    end else if (decide || mark_push) begin
      iss_blen_q <= dec_blen & {5{!mark_push}};
      iss_last_q <= dec_last || mark_push;
    end
  end

  if (ONE_BURST) begin : g_one_burst
    // The command is one burst (at most MAX_BURST beats, inside its page): all its beats.
    assign full = ileft_q[4:0];

    always_ff @(posedge clk) begin
      if (c_pop) addr_q <= c_addr[ADDR_W-1:BEAT_LG];
    end
  end else begin : g_bursts
    logic [PB_W-1:0] nb_unused;  // the issuer adds the chosen length itself
    logic            nc_unused;
    logic [  PB_W:0] page_sum;

    ers_dm_burst #(
        .BEAT_LG  (BEAT_LG),
        .MAX_BURST(MAX_BURST),
        .REM_W    (REM_W)
    ) u_burst (
        .page_beat     (addr_q[PB_W-1:0]),
        .rem           (ileft_q),
        .blen          (full),
        .next_page_beat(nb_unused),
        .page_carry    (nc_unused)
    );

    // The burst never crosses the page: the page-local sum carries exactly at the boundary.
    assign page_sum = {1'b0, addr_q[PB_W-1:0]} + (PB_W + 1)'(iss_blen_q);

    always_ff @(posedge clk) begin
      if (c_pop) begin
        addr_q <= c_addr[ADDR_W-1:BEAT_LG];
      end else if (iss_take && !iss_mark_q) begin
        addr_q[PB_W-1:0] <= page_sum[PB_W-1:0];
        if (page_sum[PB_W]) begin
          addr_q[ADDR_W-BEAT_LG-1:PB_W] <= addr_q[ADDR_W-BEAT_LG-1:PB_W] + UA_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------- state machine
  // The next state st_n is computed with the kill logic (below), by KILL.
  assign cmd_end = (st_q == ST_RUN) && !w_need && in_done_q && (ileft_q == '0) && !iss_pend_q;
  assign c_pop   = c_valid && ((st_q == ST_IDLE) || cmd_end);

  always_ff @(posedge clk) begin
    if (rst) st_q <= ST_IDLE;
    else st_q <= st_n;
  end

  // ---------------------------------------------------------------- counters
  logic [CL_W:0] bl_sub;

  assign bl_sub = {1'b0, bl_q} - (CL_W + 1)'(stream.nbytes);

  always_ff @(posedge clk) begin
    if (rst) begin
      wleft_q   <= '0;
      ileft_q   <= '0;
      bl_q      <= '0;
      in_done_q <= 1'b0;
      slot_q    <= '0;
      off_q     <= '0;
    end else if (c_pop) begin
      wleft_q   <= load_beats;
      ileft_q   <= load_beats;
      bl_q      <= c_len;
      in_done_q <= 1'b0;
      slot_q    <= c_slot;
      off_q     <= c_addr[BEAT_LG-1:0];
    end else begin
      if (wr_in || wr_close) wleft_q <= wleft_q - REM_W'(1);
      if (iss_take) ileft_q <= ileft_q - REM_W'(iss_blen_q);
      if (consume) bl_q <= bl_sub[CL_W] ? '0 : bl_sub[CL_W-1:0];
      if (consume && stream.last) in_done_q <= 1'b1;
    end
  end

  // Promised bytes: raised by the producer's promises, lowered by every byte taken.
  if (PROMISE) begin : g_pend
    logic [PEND_W-1:0] pend_add;
    logic [PEND_W-1:0] pend_sub;
    assign pend_add = prom_valid ? PEND_W'(prom_bytes) : '0;
    assign pend_sub = consume ? PEND_W'(stream.nbytes) : '0;

    always_ff @(posedge clk) begin
      if (rst) pend_q <= '0;
      else pend_q <= pend_q + pend_add - pend_sub;
    end
  end else begin : g_no_pend
    logic prom_unused;
    assign pend_q = '0;
    assign prom_unused = prom_valid ^ (^prom_bytes) ^ (^pend_q);
  end

  // ---------------------------------------------------------------- kill and pointers
  // Buffer pointers and the issue lag; a kill takes back the beats written beyond the issued
  // and queued ones.
  // The kill logic, the next state and the write pointer and lag follow, by KILL.
  logic signed [LAG_W-1:0] lag_step;
  assign lag_step = lag_q + LAG_W'(iss_beats) - LAG_W'(go);

  always_ff @(posedge clk) begin
    if (rst) rp_q <= '0;
    else rp_q <= rp_q + PW'(rd_beat);
  end

  if (KILL) begin : g_kill
    // A kill does not wait for a queued burst: the burst may wait for the AW arbiter behind
    // writes outstanding whose W beats are the ones the kill writes as zero beats. A burst
    // taken in ST_KILL raises the lag, and its beats not yet written are written as zero beats.
    // The beats already written for the queued burst stay in the buffer (the W engine reads
    // them from there when it is taken: a status burst's beats never bypass the buffer); only
    // the written beats beyond it (excess) are taken back.
    logic kill_enter;
    logic kill_done;  // issued beats written, stream drained
    logic signed [LAG_W-1:0] kill_keep;  // beats of the queued burst (none for a marker)
    logic signed [LAG_W-1:0] kill_excess;  // written beats beyond the issued and queued ones
    assign kill_keep   = LAG_W'(iss_blen_q & {5{iss_pend_q && !iss_mark_q}});
    assign kill_excess = -lag_q - kill_keep;
    assign kill_now    = failed[slot_q];
    assign kill_enter  = (st_q == ST_RUN) && !cmd_end && kill_now;
    assign kill_done   = (st_q == ST_KILL) && (lag_q == '0) && in_done_q && !iss_pend_q;
    assign mark_push   = kill_done && (ileft_q != '0);
    assign wr_kill     = (st_q == ST_KILL) && (lag_q > 0) && can_write;
    assign drain       = (st_q == ST_KILL) && !in_done_q;

    always_ff @(posedge clk) begin
      if (rst) iss_mark_q <= 1'b0;
      else if (decide || mark_push) iss_mark_q <= mark_push;
      else if (iss_take) iss_mark_q <= 1'b0;
    end

    always_comb begin
      st_n = st_q;
      case (st_q)
        ST_IDLE: if (c_valid) st_n = ST_RUN;
        ST_RUN: begin
          if (cmd_end) st_n = c_valid ? ST_RUN : ST_IDLE;
          else if (kill_enter) st_n = ST_KILL;
        end
        ST_KILL: begin
          if (kill_done) st_n = (ileft_q != '0) ? ST_MARK : ST_IDLE;
        end
        default: if (iss_take) st_n = ST_IDLE;
      endcase
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        wp_q  <= '0;
        lag_q <= '0;
      end else if (kill_enter && kill_excess > 0) begin
        wp_q  <= wp_q - PW'(kill_excess);
        lag_q <= LAG_W'(iss_beats) - kill_keep;
      end else begin
        wp_q  <= wp_q + PW'(go);
        lag_q <= lag_step;
      end
    end
  end else begin : g_no_kill
    // Commands are never cut: the channel only runs them (ST_KILL and ST_MARK are not used).
    logic failed_unused;
    assign failed_unused = ^failed;
    assign kill_now      = 1'b0;
    assign mark_push     = 1'b0;
    assign wr_kill       = 1'b0;
    assign drain         = 1'b0;
    assign iss_mark_q    = 1'b0;

    always_comb begin
      st_n = st_q;
      if (st_q == ST_IDLE) begin
        if (c_valid) st_n = ST_RUN;
      end else if (cmd_end && !c_valid) begin
        st_n = ST_IDLE;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        wp_q  <= '0;
        lag_q <= '0;
      end else begin
        wp_q  <= wp_q + PW'(go);
        lag_q <= lag_step;
      end
    end
  end

  // ---------------------------------------------------------------- buffer RAM
  logic [BUF_NG-1:0] perr_buf;  // failing bytes of the word read

  ers_ram_1r1w #(
      .W     (DW + BW),
      .DEPTH (BUF_DEPTH),
      .PAR_ID(PAR_ID)
  ) u_buf (
      .clk    (clk),
      .rst    (rst),
      .inj    (par_inj),
      .wr_en  (go),
      .wr_addr(wp_q[BUF_AW-1:0]),
      .wr_data({strb, beat}),
      .rd_en  (rd_beat),
      .rd_addr(rp_q[BUF_AW-1:0]),
      .rd_data(rd_data),
      .rd_perr(perr_buf)
  );

  assign rd_perr     = (perr_buf != '0);
  assign rd_addr     = PAR_ADDR_W'(rp_q[BUF_AW-1:0]);

  // ---------------------------------------------------------------- queued burst
  // A marker carries no address or length; its slot and command-last flag close the command.
  assign bq_valid    = iss_pend_q;
  assign bq_addr     = {addr_q, {BEAT_LG{1'b0}}} & {ADDR_W{!iss_mark_q}};
  assign bq_blen     = iss_blen_q;
  assign bq_slot     = slot_q;
  assign bq_cmd_last = iss_last_q;
  assign bq_marker   = iss_mark_q;
endmodule
