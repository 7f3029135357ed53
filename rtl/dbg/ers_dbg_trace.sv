// ers_dbg_trace: trace buffer of the debug and performance monitor.
// Seven event sources (types 1..7: descriptor accepted, job dispatched, first read, codeword
// decision, completion, AXI error, abort) each build a 128-bit entry {word3, word2, word1,
// timestamp} into one holding register per type; an event whose holding register is still full
// is dropped and counted. Each cycle the full holding register of the lowest type is written
// to the trace RAM (ers_ram_1p, TRACE_DEPTH entries) at the write pointer: wrap or stop when
// full, stop-on-uncorrectable trigger after TRC_POST more entries. Every decision is traced; a
// discarded one as uncorrectable with reason UNC_DISCARDED and no counts, and it never sets the
// trigger. A window read uses the RAM port in a cycle without a write; an entry written since
// reset that fails its parity check reads with word 1 bit 15 (PERR) set and is reported on
// perr (once per window read). Free-running timestamp.
// Latency: an event is held from the cycle after its tap; written one cycle later at the
// earliest; read data (rd_ack) and the report two cycles after the read is issued. Never
// stalls anything.
module ers_dbg_trace
  import ers_pkg::*;
#(
    parameter int N_QUEUES = 8,
    parameter int TRACE_DEPTH = 1024,
    localparam int TA_W = $clog2(TRACE_DEPTH)
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    // control (monitor registers)
    input logic enable,
    input logic stop_full,
    input logic trig_unc,
    input logic [7:0] event_mask,
    input logic [15:0] post,
    input logic clear,
    // status
    output logic [TA_W-1:0] wr_ptr,
    output logic wrapped,
    output logic stopped,
    output logic triggered,
    output logic [DBG_TS_W-1:0] timestamp,
    output logic [3:0] drop_n,  // drops this cycle
    // job slot tables
    input logic [N_JOBS-1:0][QUEUE_W-1:0] slot_queue,
    input logic [N_JOBS-1:0][TAG_W-1:0] slot_tag,
    // registered events (ers_dbg_tap)
    input logic [N_QUEUES-1:0] accept_v,
    input logic [N_QUEUES-1:0][15:0] accept_head,
    input logic info_v,
    input logic [JOB_W-1:0] info_slot,
    input logic [TAG_W-1:0] info_tag,
    input logic [CW_IDX_W-1:0] info_count,
    input logic info_encode,
    input logic [PROF_W-1:0] info_prof,
    input logic [7:0] info_status,
    input logic first_rd_v,
    input logic [JOB_W-1:0] first_rd_slot,
    input logic dec_v,
    input logic dec_ok,
    input unc_reason_e dec_reason,
    input logic [CNT_W-1:0] dec_nerr,
    input logic [CNT_W-1:0] dec_nera,
    input logic dec_discard,  // discarded decision
    input logic dec_rbd,  // decided by the rebuild unit
    input logic dec_rebuild,  // codeword of a rebuild job (ctx.rebuild)
    input logic dec_unchecked,  // rebuilt with e = n-k
    input logic [JOB_W-1:0] dec_slot,
    input logic [CW_IDX_W-1:0] dec_cw_idx,
    input logic cpl_v,
    input logic [JOB_W-1:0] cpl_slot,
    input logic [TAG_W-1:0] cpl_tag,
    input logic [7:0] cpl_status,
    input logic [QUEUE_W-1:0] cpl_queue,
    input logic [15:0] cpl_ncw,
    input logic [31:0] cpl_nsym,
    input logic rderr_v,
    input logic [JOB_W-1:0] rderr_slot,
    input logic [2:0] rderr_stream,
    input logic [1:0] rderr_resp,
    input logic wrerr_v,
    input logic [JOB_W-1:0] wrerr_slot,
    input logic [2:0] wrerr_chan,
    input logic [1:0] wrerr_resp,
    input logic alloc_v,
    input logic [JOB_W-1:0] alloc_slot,
    input logic [N_QUEUES-1:0] abort_v,
    // window read of one entry
    input logic rd_req,
    input logic [TA_W-1:0] rd_idx,
    output logic rd_ack,
    output logic [DBG_TRC_W-1:0] rd_data,
    // parity error of an entry read through the window (entry 0: the trace RAM)
    ers_perr_if.src perr
);
  localparam int N_TYPES = 8;  // type 0 unused
  localparam int EV_W = 96;  // words 1..3 of an entry
  localparam int Q_W = (N_QUEUES > 1) ? $clog2(N_QUEUES) : 1;
  localparam int T_ACC = 1;
  localparam int T_DISP = 2;
  localparam int T_FRD = 3;
  localparam int T_DEC = 4;
  localparam int T_CPL = 5;
  localparam int T_ERR = 6;
  localparam int T_ABORT = 7;
  // Decision entry: word 3 (entry bits 64 and up of words 1..3) bit 0 uncorrectable, 3:1 reason,
  // 6:4 the status record's rebuild flags (rebuilt, fallback, unchecked).
  localparam int DEC_UNC_BIT = 64;
  localparam int DEC_REASON_LSB = 65;
  localparam int REASON_W = $bits(unc_reason_e);
  localparam int PERR_BIT = 32 + ers_reg_pkg::TRC_PERR_BIT;  // word 1 bit 15 of an entry
  localparam int NG = (DBG_TRC_W + PAR_GRAIN - 1) / PAR_GRAIN;  // parity bytes of an entry

  if (TRACE_DEPTH < 2 || (TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0) begin : g_bad_param0
    $fatal(1, "ers_dbg_trace: TRACE_DEPTH must be a power of two");
  end
  if (N_QUEUES < 1 || N_QUEUES > 8) begin : g_bad_param1
    $fatal(1, "ers_dbg_trace: N_QUEUES must be 1..8");
  end

  logic        [  N_TYPES-1:0]               ev_v;  // event of each type this cycle
  logic        [  N_TYPES-1:0][    EV_W-1:0] ev_data;
  logic        [  N_TYPES-1:0]               ev_extra;  // a second event of the type: dropped
  logic        [  N_TYPES-1:0]               hold_v;
  logic        [  N_TYPES-1:0][    EV_W-1:0] hold_data;
  logic        [  N_TYPES-1:0][DBG_TS_W-1:0] hold_ts;
  logic        [  N_TYPES-1:0]               take;  // event loaded into its holding register
  logic        [  N_TYPES-1:0]               wr_sel;  // holding register written this cycle
  logic                                      wr;
  logic        [DBG_TRC_W-1:0]               wr_data;
  logic                                      recording;
  logic                                      ram_en;
  logic                                      rd_go;
  logic        [     TA_W-1:0]               ram_addr;
  logic        [     TA_W-1:0]               wr_ptr_next;
  logic                                      wr_last;
  logic                                      wr_unc_dec;
  logic        [         15:0]               post_left;
  logic        [   N_JOBS-1:0]               first_seen;
  logic        [      Q_W-1:0]               acc_q;
  logic        [      Q_W-1:0]               abort_q;

  // Decision entry fields (a discarded decision: uncorrectable, UNC_DISCARDED, no counts).
  logic                                      dec_unc;
  unc_reason_e                               dec_reason_tr;
  logic        [    CNT_W-1:0]               dec_nerr_tr;
  logic        [    CNT_W-1:0]               dec_nera_tr;
  unc_reason_e                               held_reason;  // reason of the held decision entry
  logic        [          2:0]               dec_flags_tr;  // {unchecked, fallback, rebuilt}

  assign recording = enable && !stopped;

  // ---------------------------------------------------------------- event sources
  // Lowest queue of a multi-queue event; the others are dropped.
  always_comb begin
    acc_q   = '0;
    abort_q = '0;
    for (int q = N_QUEUES - 1; q >= 0; q--) begin
      if (accept_v[q]) acc_q = Q_W'(q);
      if (abort_v[q]) abort_q = Q_W'(q);
    end
  end

  function automatic logic [31:0] word1(input logic [3:0] t, input logic [QUEUE_W-1:0] q,
                                        input logic [JOB_W-1:0] s, input logic [TAG_W-1:0] tag);
    return {tag, 6'd0, s, 1'b0, q, t};
  endfunction

  always_comb begin
    ev_v = '0;
    ev_data = '0;
    ev_extra = '0;
    // descriptor accepted: SQ head after it
    ev_v[T_ACC] = accept_v != '0;
    ev_extra[T_ACC] = (accept_v & (accept_v - N_QUEUES'(1))) != '0;
    ev_data[T_ACC] = {32'd0, 16'd0, accept_head[acc_q], word1(4'(T_ACC), QUEUE_W'(acc_q), '0, '0)};
    // job dispatched
    ev_v[T_DISP] = info_v;
    ev_data[T_DISP] = {
      32'd0,
      info_status,
      1'b0,
      info_prof,
      3'd0,
      info_encode,
      info_count,
      word1(4'(T_DISP), slot_queue[info_slot], info_slot, info_tag)
    };
    // first data read command of the job
    ev_v[T_FRD] = first_rd_v && !first_seen[first_rd_slot];
    ev_data[T_FRD] = {
      64'd0, word1(4'(T_FRD), slot_queue[first_rd_slot], first_rd_slot, slot_tag[first_rd_slot])
    };
    // codeword decision, discarded ones included
    ev_v[T_DEC] = dec_v;
    ev_data[T_DEC] = {
      25'd0,
      dec_flags_tr,
      dec_reason_tr,
      dec_unc,
      8'(dec_nera_tr),
      8'(dec_nerr_tr),
      dec_cw_idx,
      word1(4'(T_DEC), slot_queue[dec_slot], dec_slot, slot_tag[dec_slot])
    };
    // completion entry handed to the writer
    ev_v[T_CPL] = cpl_v;
    ev_data[T_CPL] = {
      cpl_nsym, cpl_ncw, 8'd0, cpl_status, word1(4'(T_CPL), cpl_queue, cpl_slot, cpl_tag)
    };
    // AXI error of a command (read first)
    ev_v[T_ERR] = rderr_v || wrerr_v;
    ev_extra[T_ERR] = rderr_v && wrerr_v;
    if (rderr_v) begin
      ev_data[T_ERR] = {
        32'd0,
        23'd0,
        1'b0,
        1'b0,
        rderr_stream,
        2'd0,
        rderr_resp,
        word1(4'(T_ERR), slot_queue[rderr_slot], rderr_slot, slot_tag[rderr_slot])
      };
    end else begin
      ev_data[T_ERR] = {
        32'd0,
        23'd0,
        1'b1,
        1'b0,
        wrerr_chan,
        2'd0,
        wrerr_resp,
        word1(4'(T_ERR), slot_queue[wrerr_slot], wrerr_slot, slot_tag[wrerr_slot])
      };
    end
    // queue abort
    ev_v[T_ABORT] = abort_v != '0;
    ev_extra[T_ABORT] = (abort_v & (abort_v - N_QUEUES'(1))) != '0;
    ev_data[T_ABORT] = {64'd0, word1(4'(T_ABORT), QUEUE_W'(abort_q), '0, '0)};
  end

  assign dec_unc = !dec_ok || dec_discard;
  assign dec_reason_tr = dec_discard ? UNC_DISCARDED : dec_reason;
  assign dec_nerr_tr = dec_discard ? '0 : dec_nerr;
  assign dec_nera_tr = dec_discard ? '0 : dec_nera;
  // The record's flags: rebuilt by the rebuild unit, fallen back to the Chien search, unchecked.
  assign dec_flags_tr = dec_discard ? '0 : {dec_unchecked, dec_rebuild && !dec_rbd, dec_rbd};

  // A job's first read command: the flag of the slot is cleared when a job takes it.
  always_ff @(posedge clk) begin
    if (rst) begin
      first_seen <= '0;
    end else begin
      for (int s = 0; s < N_JOBS; s++) begin
        if (alloc_v && alloc_slot == JOB_W'(s)) begin
          first_seen[s] <= 1'b0;
        end else if (first_rd_v && first_rd_slot == JOB_W'(s)) begin
          first_seen[s] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- holding registers
  // The full register of the lowest type is written this cycle (while recording).
  always_comb begin
    wr_sel = '0;
    for (int t = N_TYPES - 1; t >= 1; t--) begin
      if (hold_v[t]) wr_sel = N_TYPES'(1) << t;
    end
    if (!recording) wr_sel = '0;
  end

  assign wr = wr_sel != '0;

  // An event is taken when its register is empty or written this cycle; the other events of
  // the type in this cycle (a second queue, or a write error beside a read error) are dropped.
  always_comb begin
    take   = '0;
    drop_n = '0;
    for (int t = 1; t < N_TYPES; t++) begin
      if (recording && ev_v[t] && event_mask[t]) begin
        take[t] = !hold_v[t] || wr_sel[t];
        drop_n  = drop_n + 4'(!take[t]) + 4'(ev_extra[t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_v <= '0;
    end else if (clear) begin
      hold_v <= '0;
    end else begin
      hold_v <= (hold_v & ~wr_sel) | take;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 1; t < N_TYPES; t++) begin
      if (take[t]) begin
        hold_data[t] <= ev_data[t];
        hold_ts[t]   <= timestamp;
      end
    end
    hold_data[0] <= '0;
    hold_ts[0]   <= '0;
  end

  always_comb begin
    wr_data = '0;
    for (int t = 1; t < N_TYPES; t++) begin
      if (wr_sel[t]) wr_data = {hold_data[t], hold_ts[t]};
    end
  end

  // ---------------------------------------------------------------- write pointer and control
  assign wr_last = wr_ptr == TA_W'(TRACE_DEPTH - 1);
  assign wr_ptr_next = wr_ptr + TA_W'(1);
  // The trigger: a decision entry of an uncorrectable codeword that was not discarded.
  assign held_reason = unc_reason_e'(hold_data[T_DEC][DEC_REASON_LSB+:REASON_W]);
  assign wr_unc_dec = wr_sel[T_DEC] && hold_data[T_DEC][DEC_UNC_BIT] &&
      (held_reason != UNC_DISCARDED);

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr <= '0;
      wrapped <= 1'b0;
      stopped <= 1'b0;
      triggered <= 1'b0;
      post_left <= '0;
    end else if (clear) begin
      wr_ptr <= '0;
      wrapped <= 1'b0;
      stopped <= 1'b0;
      triggered <= 1'b0;
      post_left <= '0;
    end else if (wr) begin
      wr_ptr <= wr_ptr_next;
      if (wr_last) wrapped <= 1'b1;
      if (wr_last && stop_full) stopped <= 1'b1;
      if (!triggered && trig_unc && wr_unc_dec) begin
        triggered <= 1'b1;
        post_left <= post;
        if (post == '0) stopped <= 1'b1;
      end else if (triggered) begin
        post_left <= post_left - 16'd1;
        if (post_left == 16'd1) stopped <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      timestamp <= '0;
    end else begin
      timestamp <= timestamp + DBG_TS_W'(1);
    end
  end

  // ---------------------------------------------------------------- RAM and window read
  // A window read takes the RAM port in a cycle without a write (rd_go); the RAM answers in the
  // next cycle (rd_chk), where its failing bytes are ORed and the flag registered; the entry is
  // answered one cycle later (rd_ack) from the RAM's held read word with the flag in word 1
  // bit 15, and the flag is the report. Only entries written since reset are checked: the
  // entries written are always 0 .. n_written-1 (the pointer starts at 0 and counts up, and
  // TRC_CLEAR sets it back to 0), and a word never written holds no data to fail.
  logic                 rd_chk;  // the RAM's read word and its byte flags are out
  logic [       NG-1:0] perr_ram;  // failing bytes of the word read
  logic                 rd_perr;  // the entry answered failed its parity check
  logic [       TA_W:0] n_written;  // entries written since reset (saturates at TRACE_DEPTH)
  logic [DBG_TRC_W-1:0] ram_rd_data;

  assign rd_go = rd_req && !wr && !rd_chk && !rd_ack;
  assign ram_en = wr || rd_go;
  assign ram_addr = wr ? wr_ptr : rd_idx;

  ers_ram_1p #(
      .W     (DBG_TRC_W),
      .DEPTH (TRACE_DEPTH),
      .PAR_ID(PAR_TRACE)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .inj    (par_inj),
      .en     (ram_en),
      .we     (wr),
      .addr   (ram_addr),
      .wr_data(wr_data),
      .rd_data(ram_rd_data),
      .rd_perr(perr_ram)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      n_written <= '0;
    end else if (wr && {1'b0, wr_ptr} == n_written) begin
      n_written <= n_written + (TA_W + 1)'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_chk  <= 1'b0;
      rd_ack  <= 1'b0;
      rd_perr <= 1'b0;
    end else begin
      rd_chk  <= rd_go;
      rd_ack  <= rd_chk;
      rd_perr <= rd_chk && perr_ram != '0 && {1'b0, rd_idx} < n_written;
    end
  end

  always_comb begin
    rd_data = ram_rd_data;
    rd_data[PERR_BIT] = ram_rd_data[PERR_BIT] || rd_perr;
  end

  // One report per window read of a failing entry, from a register. The read index is held by
  // the register answer for the whole access.
  assign perr.valid = rd_perr;
  assign perr.addr  = PAR_ADDR_W'(rd_idx);
  assign perr.job   = 1'b0;
  assign perr.slot  = '0;
endmodule
