// ers_dm_wr: AXI4 write engine of the data mover: three channels (data, status records,
// completion entries; AWID = channel), AW arbiter, W engine and write-response tracking.
// Each channel (ers_dm_wr_chan) realigns its byte stream into its burst buffer and queues a
// burst once all its beats are guaranteed (written, or promised by the byte packer on the data
// channel). The AW arbiter takes one queued burst per cycle, round robin over the channels,
// within MAX_WR outstanding; a status burst never goes ahead of a data burst that can go. The W
// engine reads the bursts' beats in AW order, one per cycle as they are written, and a burst's
// first W beat waits for its own AW handshake; w_data and w_slot tag the beat on W (a data
// channel beat, its job slot). A burst of a job that has failed goes out with WSTRB = 0; every
// command gets its wrdone (a cut command through its marker). Completion entries are never cut.
// A data or status burst answered SLVERR or DECERR is reported at once on wrdone's error fields
// (the queue manager fails the job); here the job counts as failed from the cycle after (and by
// jobstat until the queue manager's failed flag of the slot falls), so its bursts stop at once.
// Latency: a queued burst is in the AW register two cycles later; a beat written into an empty
// burst buffer is on W two cycles after the write (three through the buffer's read port).
// Throughput: one W beat per cycle, bursts back to back; one AW per cycle.
// Parity: a beat read from a burst buffer (not bypassed from the channel's write) whose word
// fails its check, and every later beat of a completion burst with such a beat, leaves with
// WSTRB = 0; perr_valid[c] pulses one cycle later with the buffer word address and the job slot
// (job = 0 on the completion channel, whose command's wrdone then carries SLVERR).
module ers_dm_wr #(
    parameter int DW = 128,  // AXI data width
    parameter int MAX_WR = 8,  // writes outstanding
    localparam int BW = DW / 8,
    localparam int N_C = ers_pkg::N_WR_CHANS
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    // AXI4 AW channel
    output logic [ers_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [ers_pkg::ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    // AXI4 W channel
    output logic [DW-1:0] m_axi_wdata,
    output logic [BW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    // AXI4 B channel
    input logic [ers_pkg::AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    // write commands and byte streams per channel
    ers_wrcmd_if.dst data_wcmd,
    ers_wrdata_if.dst data_wdata,
    ers_wrcmd_if.dst status_wcmd,
    ers_wrdata_if.dst status_wdata,
    ers_wrcmd_if.dst cpl_wcmd,
    ers_wrdata_if.dst cpl_wdata,
    // bytes promised on the data channel by the byte packer
    input logic data_prom_valid,
    input logic [ers_pkg::CWB_W-1:0] data_prom_bytes,
    // command completions and write errors (queue manager)
    ers_wrdone_if.src wrdone,
    // failed job slots (queue manager)
    input logic [ers_pkg::N_JOBS-1:0] failed,
    // the beat on W: a data channel beat, and its job slot (read pacing)
    output logic w_data,
    output logic [ers_pkg::JOB_W-1:0] w_slot,
    // parity errors of the burst buffers, by channel (registered pulses)
    output logic [ers_pkg::N_WR_CHANS-1:0] perr_valid,
    output logic [ers_pkg::PAR_ADDR_W-1:0] perr_addr,  // buffer word, of the channel pulsing
    output logic [ers_pkg::N_WR_CHANS-1:0] perr_job,
    output logic [ers_pkg::JOB_W-1:0] perr_slot
);
  import ers_pkg::*;

  localparam int OST_W = $clog2(MAX_WR + 1);

  logic b_err_valid;
  logic [JOB_W-1:0] b_err_slot;
  logic [N_JOBS-1:0] b_err_fail;  // slot had a write burst with an error response
  logic [N_JOBS-1:0] failed_q;  // failed, one cycle late: its fall clears b_err_fail
  logic [N_JOBS-1:0] cut_slot;

  // The error also reaches the queue manager (wrdone.err), whose failed flag of the slot rises
  // with this mark; the mark keeps the cut local, whatever the queue manager's timing. The queue
  // manager frees the slot (the flag falls) only after every write of the job has completed, so
  // the mark lives from the error to the fall of failed and never reaches the slot's next job.
  always_ff @(posedge clk) begin
    if (rst) begin
      b_err_fail <= '0;
      failed_q   <= '0;
    end else begin
      failed_q <= failed;
      for (int j = 0; j < N_JOBS; j++) begin
        if (b_err_valid && b_err_slot == JOB_W'(j)) b_err_fail[j] <= 1'b1;
        else if (failed_q[j] && !failed[j]) b_err_fail[j] <= 1'b0;
      end
    end
  end

  assign cut_slot = failed | b_err_fail;
  localparam int WQ_DEPTH = MAX_WR + 2;
  localparam int WQ_CW = $clog2(WQ_DEPTH + 1);
  localparam int WQ_W = WCHAN_W + 5 + JOB_W;
  localparam int AW_W = AXI_ID_W + ADDR_W + 8;
  localparam int WF_DEPTH = 3;  // W output FIFO: covers the buffer read latency
  localparam int WF_CW = $clog2(WF_DEPTH + 1);
  localparam logic [N_C-1:0] KILL_MASK = 3'b011;  // data and status channels
  // Command lengths kept: data and status commands are at most count x codeword bytes of their
  // job (below 2^(CW_IDX_W + CWB_W), the queue manager's length width), a completion entry is
  // one burst of at most CPL_BURST beats; the higher length bits are zero.
  localparam int CPL_BURST = 4;
  localparam int DATA_CL_W = CW_IDX_W + CWB_W;
  localparam int CPL_CL_MIN = $clog2(CPL_BURST * BW + 1);
  localparam int CPL_CL_W = (CPL_CL_MIN > $clog2(BW) + 4) ? CPL_CL_MIN : $clog2(BW) + 4;
  // Status channel: one burst of buffer, of 16 beats while its words (with their byte parity)
  // fit the RAM wrapper's flip-flop arrays (4,096 bits), else of 8 (at 256 bits: 8 x 324 bits).
  // Records arrive at one per codeword, far below W's rate, so the shorter bursts cost nothing.
  localparam int ST_WORD = DW + BW + (DW + BW + 7) / 8;  // stored word of the status buffer
  localparam int ST_BURST = (AXI_MAX_BURST * ST_WORD <= 4096) ? AXI_MAX_BURST : AXI_MAX_BURST / 2;

  if (N_C != 3) begin : g_bad_param0
    $fatal(1, "ers_dm_wr: the channel ports assume three write channels");
  end
  if (MAX_WR < 1 || MAX_WR > 16) begin : g_bad_param1
    $fatal(1, "ers_dm_wr: MAX_WR must be 1..16");
  end
  if (ers_qm_pkg::XLEN_W > DATA_CL_W || DATA_CL_W > LEN_W) begin : g_bad_param2
    $fatal(1, "ers_dm_wr: the data command length width must hold the queue manager's lengths");
  end

  // ---------------------------------------------------------------- channels
  logic [N_C-1:0] bq_valid;
  logic [N_C-1:0] bq_ready;
  logic [ADDR_W-1:0] bq_addr[N_C];
  logic [4:0] bq_blen[N_C];
  logic [JOB_W-1:0] bq_slot[N_C];
  logic [N_C-1:0] bq_cmd_last;
  logic [N_C-1:0] bq_marker;
  logic [N_C-1:0] rd_beat;
  logic [N_C-1:0] rd_avail;
  logic [N_C-1:0] wr_now;
  logic [DW+BW-1:0] wr_word[N_C];
  logic [DW+BW-1:0] buf_data[N_C];
  logic [N_C-1:0] buf_perr;  // buf_data failed its parity check
  logic [PAR_ADDR_W-1:0] buf_raddr[N_C];  // buffer word read by rd_beat
  logic cpl_beat;  // a completion channel beat enters the W FIFO
  logic cpl_acc_q;  // an earlier beat of the completion burst under way failed its parity check
  logic cpl_par_push;  // the completion burst's last beat enters the W FIFO
  logic cpl_par_fail;  // a beat of that burst failed its parity check

  // Data: two bursts of buffer; a burst as soon as any beat is guaranteed. A promise covers its
  // codeword's whole beats, and the beats of the promised bytes left below a full burst would
  // otherwise wait for the next codeword's promise: they hold the codeword's last full beat,
  // and the next codeword's first beat would then wait behind it on W.
  ers_dm_wr_chan #(
      .DW       (DW),
      .BUF_DEPTH(2 * AXI_MAX_BURST),
      .MAX_BURST(AXI_MAX_BURST),
      .MIN_BURST(1),
      .KILL     (KILL_MASK[WC_DATA]),
      .PROMISE  (1'b1),
      .ONE_BURST(1'b0),
      .CL_W     (DATA_CL_W),
      .PAR_ID   (PAR_WBUF_DATA)
  ) u_data (
      .clk        (clk),
      .rst        (rst),
      .par_inj    (par_inj),
      .cmd        (data_wcmd),
      .stream     (data_wdata),
      .failed     (cut_slot),
      .prom_valid (data_prom_valid),
      .prom_bytes (data_prom_bytes),
      .bq_valid   (bq_valid[WC_DATA]),
      .bq_ready   (bq_ready[WC_DATA]),
      .bq_addr    (bq_addr[WC_DATA]),
      .bq_blen    (bq_blen[WC_DATA]),
      .bq_slot    (bq_slot[WC_DATA]),
      .bq_cmd_last(bq_cmd_last[WC_DATA]),
      .bq_marker  (bq_marker[WC_DATA]),
      .rd_beat    (rd_beat[WC_DATA]),
      .rd_avail   (rd_avail[WC_DATA]),
      .wr_now     (wr_now[WC_DATA]),
      .wr_word    (wr_word[WC_DATA]),
      .rd_data    (buf_data[WC_DATA]),
      .rd_perr    (buf_perr[WC_DATA]),
      .rd_addr    (buf_raddr[WC_DATA])
  );

  // Status records: a burst as soon as one beat of records is gathered. Records arrive far
  // slower than W drains; a burst that waited for 16 beats would hold the data channel's W
  // beats back for 16 cycles and add that much to the latency of the codewords behind it.
  ers_dm_wr_chan #(
      .DW       (DW),
      .BUF_DEPTH(ST_BURST),
      .MAX_BURST(ST_BURST),
      .MIN_BURST(1),
      .KILL     (KILL_MASK[WC_STATUS]),
      .PROMISE  (1'b0),
      .ONE_BURST(1'b0),
      .CL_W     (DATA_CL_W),
      .PAR_ID   (PAR_WBUF_REC)
  ) u_status (
      .clk        (clk),
      .rst        (rst),
      .par_inj    (par_inj),
      .cmd        (status_wcmd),
      .stream     (status_wdata),
      .failed     (cut_slot),
      .prom_valid (1'b0),
      .prom_bytes ('0),
      .bq_valid   (bq_valid[WC_STATUS]),
      .bq_ready   (bq_ready[WC_STATUS]),
      .bq_addr    (bq_addr[WC_STATUS]),
      .bq_blen    (bq_blen[WC_STATUS]),
      .bq_slot    (bq_slot[WC_STATUS]),
      .bq_cmd_last(bq_cmd_last[WC_STATUS]),
      .bq_marker  (bq_marker[WC_STATUS]),
      .rd_beat    (rd_beat[WC_STATUS]),
      .rd_avail   (rd_avail[WC_STATUS]),
      .wr_now     (wr_now[WC_STATUS]),
      .wr_word    (wr_word[WC_STATUS]),
      .rd_data    (buf_data[WC_STATUS]),
      .rd_perr    (buf_perr[WC_STATUS]),
      .rd_addr    (buf_raddr[WC_STATUS])
  );

  // Completion entries are 16 bytes at 16-byte aligned addresses (the CQ base is 16-byte
  // aligned): each entry is one burst of at most 4 beats inside its page (4 beats at 32-bit
  // data), so the channel has no address advance; entries are never cut, so no kill logic.
  ers_dm_wr_chan #(
      .DW       (DW),
      .BUF_DEPTH(CPL_BURST),
      .MAX_BURST(CPL_BURST),
      .MIN_BURST(CPL_BURST),
      .KILL     (KILL_MASK[WC_CPL]),
      .PROMISE  (1'b0),
      .ONE_BURST(1'b1),
      .CL_W     (CPL_CL_W),
      .PAR_ID   (PAR_WBUF_CPL)
  ) u_cpl (
      .clk        (clk),
      .rst        (rst),
      .par_inj    (par_inj),
      .cmd        (cpl_wcmd),
      .stream     (cpl_wdata),
      .failed     (cut_slot),
      .prom_valid (1'b0),
      .prom_bytes ('0),
      .bq_valid   (bq_valid[WC_CPL]),
      .bq_ready   (bq_ready[WC_CPL]),
      .bq_addr    (bq_addr[WC_CPL]),
      .bq_blen    (bq_blen[WC_CPL]),
      .bq_slot    (bq_slot[WC_CPL]),
      .bq_cmd_last(bq_cmd_last[WC_CPL]),
      .bq_marker  (bq_marker[WC_CPL]),
      .rd_beat    (rd_beat[WC_CPL]),
      .rd_avail   (rd_avail[WC_CPL]),
      .wr_now     (wr_now[WC_CPL]),
      .wr_word    (wr_word[WC_CPL]),
      .rd_data    (buf_data[WC_CPL]),
      .rd_perr    (buf_perr[WC_CPL]),
      .rd_addr    (buf_raddr[WC_CPL])
  );

  // ---------------------------------------------------------------- AW arbiter
  // A burst needs a tracker entry, an AW skid entry, a W order list entry and room under the
  // outstanding limit; a marker needs only its tracker entry. All these come from registers.
  // A status burst waits while a data burst can go: W follows AW order, so a status burst
  // granted first would put its beats ahead of data beats that may be ready and add to the
  // latency of the codewords behind them. Status bursts still drain: the data channel decides
  // at most one burst every two cycles, so it requests in at most every other cycle, and decode
  // data stop once their records find no room (the codeword buffer releases a codeword only
  // with room for its record), which leaves the arbiter to the status channel.
  logic [N_C-1:0] areq_raw;  // the channel's burst (or marker) can go
  logic [N_C-1:0] areq;
  logic [N_C-1:0] agrant;
  logic [WCHAN_W-1:0] ag;
  logic ago;
  logic aw_push;
  logic aw_in_ready;
  logic outst_avail;  // writes outstanding below MAX_WR
  logic [OST_W-1:0] outst_count_unused;  // AW queued, B not yet received (bound checker)
  logic [N_C-1:0] trk_space;
  logic wq_space;
  logic b_fire;
  logic aw_fire;

  always_comb begin
    for (int c = 0; c < N_C; c++) begin
      areq_raw[c] = bq_valid[c] && trk_space[c]
                    && (bq_marker[c] || (aw_in_ready && wq_space && outst_avail));
    end
    areq = areq_raw;
    areq[WC_STATUS] = areq_raw[WC_STATUS] && !areq_raw[WC_DATA];
  end

  ers_rr_arb #(
      .N(N_C)
  ) u_aw_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (areq),
      .accept(1'b1),
      .grant (agrant)
  );

  always_comb begin
    ag = '0;
    for (int c = 0; c < N_C; c++) begin
      if (agrant[c]) ag = WCHAN_W'(c);
    end
  end

  assign ago      = (agrant != '0);
  assign bq_ready = agrant;
  assign aw_push  = ago && !bq_marker[ag];

  // AW through a skid buffer: AWREADY reaches no arbitration logic.
  ers_skid #(
      .W(AW_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  ({AXI_ID_W'(ag), bq_addr[ag], 8'(bq_blen[ag] - 5'd1)}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;

  // Writes outstanding: a unit taken by each burst queued for AW, given back by its B response
  // (which follows the AW handshake, so a unit is never given back before it is taken).
  ers_credit #(
      .MAX(MAX_WR)
  ) u_outst (
      .clk  (clk),
      .rst  (rst),
      .take (aw_push),
      .give (b_fire),
      .avail(outst_avail),
      .count(outst_count_unused)
  );

  // ---------------------------------------------------------------- response tracking
  ers_dm_wr_resp #(
      .MAX_WR(MAX_WR)
  ) u_resp (
      .clk          (clk),
      .rst          (rst),
      .push         (ago),
      .push_chan    (ag),
      .push_needs_b (!bq_marker[ag]),
      .push_cmd_last(bq_cmd_last[ag]),
      .push_slot    (bq_slot[ag]),
      .trk_space    (trk_space),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .wrdone       (wrdone),
      .err_valid    (b_err_valid),
      .err_slot     (b_err_slot),
      .par_push     (cpl_par_push),
      .par_fail     (cpl_par_fail)
  );

  // ---------------------------------------------------------------- W order list
  logic wq_valid;
  logic wq_pop;
  logic [WQ_W-1:0] wq_data;
  logic [WQ_CW-1:0] wq_count_unused;
  logic [WCHAN_W-1:0] h_chan;
  logic [4:0] h_blen;
  logic [JOB_W-1:0] h_slot;
  logic wq_skip;  // the burst queued in this cycle is taken by the W engine at once

  ers_fifo #(
      .W    (WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(aw_push && !wq_skip),
      .wr_ready(wq_space),
      .wr_data ({ag, bq_blen[ag], bq_slot[ag]}),
      .rd_valid(wq_valid),
      .rd_ready(wq_pop),
      .rd_data (wq_data),
      .count   (wq_count_unused)
  );

  assign {h_chan, h_blen, h_slot} = wq_data;

  // ---------------------------------------------------------------- W engine
  // With no burst under way the next burst is read straight away; a burst in progress reads one
  // beat per cycle as its channel has one, and the next burst is loaded with its last beat. The
  // next burst is the head of the W order list or, when the list is empty, the burst queued in
  // this cycle, which then skips the list: a codeword's first beat often shares its bus beat
  // with the previous codeword's end, so its burst is queued (on its promise) in the cycle the
  // beat is written, and a trip through the list would cost that beat a cycle on W. A channel
  // whose buffer is empty hands over the beat it writes in this cycle (bypass), one cycle ahead
  // of the buffer's read port.
  logic cur_valid_q;
  logic [WCHAN_W-1:0] cur_chan_q;
  logic [4:0] cur_left_q;  // beats of the burst not yet read from the buffer
  logic [JOB_W-1:0] cur_slot_q;
  logic use_head;  // no burst under way: the next burst is the one to read
  logic nx_valid;  // a next burst: the W order list's head, or the burst queued now
  logic [WCHAN_W-1:0] nx_chan;
  logic [4:0] nx_blen;
  logic [JOB_W-1:0] nx_slot;
  logic nx_take;  // the engine takes the next burst in this cycle
  logic [WCHAN_W-1:0] r_chan;
  logic [4:0] r_left;
  logic [JOB_W-1:0] r_slot;
  logic credit_ok;
  logic rd_go;
  logic rd_last;
  logic p_valid;
  logic [WCHAN_W-1:0] p_chan;
  logic p_last;
  logic p_kill;
  logic [JOB_W-1:0] p_slot;
  logic [WF_CW-1:0] wf_count;
  logic wf_space_unused;  // never full: reads are issued against its room
  logic wf_valid;
  logic wf_pop;
  logic w_mid_q;  // a W burst is under way
  logic [OST_W-1:0] aw_open_q;  // AW handshakes minus W bursts started
  logic w_start;
  logic byp;  // the beat comes from the channel's write in this cycle
  logic p_byp;
  logic [DW+BW-1:0] p_word;
  logic [DW+BW-1:0] p_buf;
  logic [PAR_ADDR_W-1:0] p_addr;  // buffer word read for the beat
  logic p_perr;  // the beat read from its buffer failed its parity check
  logic p_zero;  // the beat goes out with WSTRB = 0

  assign nx_valid  = wq_valid || aw_push;
  assign nx_chan   = wq_valid ? h_chan : ag;
  assign nx_blen   = wq_valid ? h_blen : bq_blen[ag];
  assign nx_slot   = wq_valid ? h_slot : bq_slot[ag];
  assign use_head  = !cur_valid_q;
  assign r_chan    = use_head ? nx_chan : cur_chan_q;
  assign r_left    = use_head ? nx_blen : cur_left_q;
  assign r_slot    = use_head ? nx_slot : cur_slot_q;
  assign credit_ok = ((WF_CW + 1)'(wf_count) + (WF_CW + 1)'(p_valid) < (WF_CW + 1)'(WF_DEPTH));
  assign byp       = !rd_avail[r_chan] && wr_now[r_chan];
  assign rd_go     = credit_ok && (!use_head || nx_valid) && (rd_avail[r_chan] || byp);
  assign rd_last   = rd_go && (r_left == 5'd1);
  assign nx_take   = use_head ? rd_go : (rd_last && nx_valid);
  assign wq_pop    = nx_take && wq_valid;
  assign wq_skip   = nx_take && !wq_valid;

  always_comb begin
    for (int c = 0; c < N_C; c++) begin
      rd_beat[c] = rd_go && (r_chan == WCHAN_W'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cur_valid_q <= 1'b0;
    end else if (use_head) begin
      cur_valid_q <= rd_go && !rd_last;
    end else if (rd_last) begin
      cur_valid_q <= nx_valid;
    end
  end

  // The burst under way (channel, beats left, slot) is control state: reset with its valid.
  always_ff @(posedge clk) begin
    if (rst) begin
      cur_chan_q <= '0;
      cur_left_q <= '0;
      cur_slot_q <= '0;
    end else if (nx_take) begin
      cur_chan_q <= nx_chan;
      cur_left_q <= use_head ? nx_blen - 5'd1 : nx_blen;
      cur_slot_q <= nx_slot;
    end else if (rd_go) begin
      cur_left_q <= cur_left_q - 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) p_valid <= 1'b0;
    else p_valid <= rd_go;
  end

  // WSTRB is cleared for a burst of a job that has failed.
  always_ff @(posedge clk) begin
    if (rd_go) begin
      p_chan <= r_chan;
      p_last <= (r_left == 5'd1);
      p_kill <= KILL_MASK[r_chan] && cut_slot[r_slot];
      p_slot <= r_slot;
      p_byp  <= byp;
      p_addr <= buf_raddr[r_chan];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_go && byp) p_word <= wr_word[r_chan];
  end

  assign p_buf  = p_byp ? p_word : buf_data[p_chan];

  // Parity: a beat read from its buffer is checked as it enters the W FIFO (the wrappers' byte
  // flags ORed per channel, the channel's picked); a failing beat never leaves with strobes.
  // A bypassed beat is taken from the channel's write, not read from the RAM: no check.
  // A completion entry is one burst whose last bytes hold the phase bit: once one of its beats
  // has failed, its later beats leave with WSTRB = 0 too, so the entry is either whole or
  // without its phase bit (not owned by software).
  assign p_perr = !p_byp && buf_perr[p_chan];
  assign p_zero = p_kill || p_perr || ((p_chan == WCHAN_W'(WC_CPL)) && cpl_acc_q);

  // Each beat carries its channel (data or not) and job slot, for the read pacing.
  ers_fifo #(
      .W    (DW + BW + 2 + JOB_W),
      .DEPTH(WF_DEPTH)
  ) u_wf (
      .clk(clk),
      .rst(rst),
      .wr_valid(p_valid),
      .wr_ready(wf_space_unused),
      .wr_data({
        p_buf[DW+BW-1:DW] & {BW{!p_zero}},
        p_buf[DW-1:0],
        p_last,
        p_chan == WCHAN_W'(WC_DATA),
        p_slot
      }),
      .rd_valid(wf_valid),
      .rd_ready(wf_pop),
      .rd_data({m_axi_wstrb, m_axi_wdata, m_axi_wlast, w_data, w_slot}),
      .count(wf_count)
  );

  // Parity reports: one registered pulse per failing beat read for W, on its channel's entry.
  // Data and status beats name their job; a completion entry's beat does not (no job's
  // traffic): its command's wrdone carries SLVERR instead (ers_dm_wr_resp).
  always_ff @(posedge clk) begin
    if (rst) begin
      perr_valid <= '0;
    end else begin
      for (int c = 0; c < N_C; c++) begin
        perr_valid[c] <= p_valid && p_perr && (p_chan == WCHAN_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      perr_addr <= p_addr;
      perr_slot <= p_slot;
    end
  end

  assign perr_job     = KILL_MASK;  // data and status: job traffic

  // Completion channel: a burst (= its command) failed when any of its beats failed; the flag
  // is handed to the response tracking with the burst's last beat, before its B can arrive.
  assign cpl_beat     = p_valid && (p_chan == WCHAN_W'(WC_CPL));
  assign cpl_par_push = cpl_beat && p_last;
  assign cpl_par_fail = cpl_acc_q || p_perr;

  always_ff @(posedge clk) begin
    if (rst) cpl_acc_q <= 1'b0;
    else if (cpl_beat) cpl_acc_q <= !p_last && cpl_par_fail;
  end

  // W follows its AW: a burst starts only when more AWs were accepted than W bursts started.
  assign m_axi_wvalid = wf_valid && (w_mid_q || (aw_open_q != '0));
  assign wf_pop       = m_axi_wvalid && m_axi_wready;
  assign w_start      = wf_pop && !w_mid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_mid_q   <= 1'b0;
      aw_open_q <= '0;
    end else begin
      if (wf_pop) w_mid_q <= !m_axi_wlast;
      aw_open_q <= aw_open_q + OST_W'(aw_fire) - OST_W'(w_start);
    end
  end
endmodule
