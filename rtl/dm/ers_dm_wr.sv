// ers_dm_wr: AXI4 write engine of the data mover: three channels (data, status records,
// completion entries; AWID = channel), AW arbiter, W engine and write-response tracking.
// Each channel realigns its byte stream into its burst buffer (ers_dm_wr_chan). The AW
// arbiter takes one buffered burst per cycle, round robin over the channels at burst
// granularity, within MAX_WR outstanding; the W engine reads the bursts' beats in AW order,
// one per cycle, and a burst's first W beat waits for its own AW handshake. A failed job's
// buffered bursts are dropped (skipped in the buffer, no AW), a burst already past its AW goes
// out with WSTRB = 0, and its command still gets its wrdone. Completion entries never drop.
// Latency: a buffered burst is in the AW register two cycles after its last beat entered the
// channel; its first W beat is valid two cycles after that if W was idle and the AW was taken.
// Throughput: one W beat per cycle, bursts back to back.
module ers_dm_wr #(
    parameter int DW = 128,  // AXI data width
    parameter int MAX_WR = 8,  // writes outstanding
    localparam int BW = DW / 8,
    localparam int N_C = ers_pkg::N_WR_CHANS
) (
    input  logic                                     clk,
    input  logic                                     rst,
    // AXI4 AW channel
    output logic             [ers_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic             [  ers_pkg::ADDR_W-1:0] m_axi_awaddr,
    output logic             [                  7:0] m_axi_awlen,
    output logic                                     m_axi_awvalid,
    input  logic                                     m_axi_awready,
    // AXI4 W channel
    output logic             [               DW-1:0] m_axi_wdata,
    output logic             [               BW-1:0] m_axi_wstrb,
    output logic                                     m_axi_wlast,
    output logic                                     m_axi_wvalid,
    input  logic                                     m_axi_wready,
    // AXI4 B channel
    input  logic             [ers_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic             [                  1:0] m_axi_bresp,
    input  logic                                     m_axi_bvalid,
    output logic                                     m_axi_bready,
    // write commands and byte streams per channel
           ers_wrcmd_if.dst                          data_wcmd,
           ers_wrdata_if.dst                         data_wdata,
           ers_wrcmd_if.dst                          status_wcmd,
           ers_wrdata_if.dst                         status_wdata,
           ers_wrcmd_if.dst                          cpl_wcmd,
           ers_wrdata_if.dst                         cpl_wdata,
    // command completions
           ers_wrdone_if.src                         wrdone,
    // failed job slots (queue manager)
    input  logic             [  ers_pkg::N_JOBS-1:0] failed
);
  import ers_pkg::*;

  localparam int OST_W = $clog2(MAX_WR + 1);
  localparam int WQ_DEPTH = MAX_WR + 2;
  localparam int WQ_CW = $clog2(WQ_DEPTH + 1);
  localparam int WQ_W = WCHAN_W + 5 + JOB_W + 1;
  localparam int WF_DEPTH = 3;  // W output FIFO: covers the buffer read latency
  localparam int WF_CW = $clog2(WF_DEPTH + 1);
  localparam logic [N_C-1:0] KILL_MASK = 3'b011;  // data and status channels

  if (N_C != 3) begin : g_bad_param0
    $fatal(1, "ers_dm_wr: the channel ports assume three write channels");
  end
  if (MAX_WR < 1 || MAX_WR > 16) begin : g_bad_param1
    $fatal(1, "ers_dm_wr: MAX_WR must be 1..16");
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
  logic [N_C-1:0] skip;
  logic [4:0] skip_blen;
  logic [DW+BW-1:0] buf_data[N_C];

  ers_dm_wr_chan #(
      .DW       (DW),
      .BUF_DEPTH(2 * AXI_MAX_BURST),
      .MAX_BURST(AXI_MAX_BURST),
      .KILL     (KILL_MASK[WC_DATA])
  ) u_data (
      .clk        (clk),
      .rst        (rst),
      .cmd        (data_wcmd),
      .stream     (data_wdata),
      .failed     (failed),
      .bq_valid   (bq_valid[WC_DATA]),
      .bq_ready   (bq_ready[WC_DATA]),
      .bq_addr    (bq_addr[WC_DATA]),
      .bq_blen    (bq_blen[WC_DATA]),
      .bq_slot    (bq_slot[WC_DATA]),
      .bq_cmd_last(bq_cmd_last[WC_DATA]),
      .bq_marker  (bq_marker[WC_DATA]),
      .rd_beat    (rd_beat[WC_DATA]),
      .skip       (skip[WC_DATA]),
      .skip_blen  (skip_blen),
      .rd_data    (buf_data[WC_DATA])
  );

  ers_dm_wr_chan #(
      .DW       (DW),
      .BUF_DEPTH(AXI_MAX_BURST),
      .MAX_BURST(AXI_MAX_BURST),
      .KILL     (KILL_MASK[WC_STATUS])
  ) u_status (
      .clk        (clk),
      .rst        (rst),
      .cmd        (status_wcmd),
      .stream     (status_wdata),
      .failed     (failed),
      .bq_valid   (bq_valid[WC_STATUS]),
      .bq_ready   (bq_ready[WC_STATUS]),
      .bq_addr    (bq_addr[WC_STATUS]),
      .bq_blen    (bq_blen[WC_STATUS]),
      .bq_slot    (bq_slot[WC_STATUS]),
      .bq_cmd_last(bq_cmd_last[WC_STATUS]),
      .bq_marker  (bq_marker[WC_STATUS]),
      .rd_beat    (rd_beat[WC_STATUS]),
      .skip       (skip[WC_STATUS]),
      .skip_blen  (skip_blen),
      .rd_data    (buf_data[WC_STATUS])
  );

  // Completion entries are 16 bytes: bursts of at most 4 beats (one entry at 32-bit data).
  ers_dm_wr_chan #(
      .DW       (DW),
      .BUF_DEPTH(4),
      .MAX_BURST(4),
      .KILL     (KILL_MASK[WC_CPL])
  ) u_cpl (
      .clk        (clk),
      .rst        (rst),
      .cmd        (cpl_wcmd),
      .stream     (cpl_wdata),
      .failed     (failed),
      .bq_valid   (bq_valid[WC_CPL]),
      .bq_ready   (bq_ready[WC_CPL]),
      .bq_addr    (bq_addr[WC_CPL]),
      .bq_blen    (bq_blen[WC_CPL]),
      .bq_slot    (bq_slot[WC_CPL]),
      .bq_cmd_last(bq_cmd_last[WC_CPL]),
      .bq_marker  (bq_marker[WC_CPL]),
      .rd_beat    (rd_beat[WC_CPL]),
      .skip       (skip[WC_CPL]),
      .skip_blen  (skip_blen),
      .rd_data    (buf_data[WC_CPL])
  );

  // ---------------------------------------------------------------- AW arbiter
  logic [N_C-1:0] drop;  // the burst is not issued: marker, or a failed job's burst
  logic [N_C-1:0] need_trk;
  logic [N_C-1:0] need_wq;
  logic [N_C-1:0] areq;
  logic [N_C-1:0] agrant;
  logic [WCHAN_W-1:0] ag;
  logic ago;
  logic aw_free;
  logic aw_load;
  logic [OST_W-1:0] outst_q;  // AW loaded and B not yet received
  logic [N_C-1:0] trk_space;
  logic wq_space;
  logic wq_push;
  logic b_fire;

  assign aw_free = !m_axi_awvalid || m_axi_awready;

  always_comb begin
    for (int c = 0; c < N_C; c++) begin
      drop[c] = bq_marker[c] || (KILL_MASK[c] && failed[bq_slot[c]]);
      need_trk[c] = !drop[c] || bq_cmd_last[c];
      need_wq[c] = !bq_marker[c];
      areq[c] = bq_valid[c] && (!need_trk[c] || trk_space[c]) && (!need_wq[c] || wq_space)
                && (drop[c] || (aw_free && (outst_q < OST_W'(MAX_WR))));
    end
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
  assign aw_load  = ago && !drop[ag];
  assign wq_push  = ago && need_wq[ag];

  always_ff @(posedge clk) begin
    if (rst) begin
      m_axi_awvalid <= 1'b0;
    end else if (aw_free) begin
      m_axi_awvalid <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awid   <= AXI_ID_W'(ag);
      m_axi_awaddr <= bq_addr[ag];
      m_axi_awlen  <= 8'(bq_blen[ag] - 5'd1);
    end
  end

  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (rst) outst_q <= '0;
    else outst_q <= outst_q + OST_W'(aw_load) - OST_W'(b_fire);
  end

  // ---------------------------------------------------------------- response tracking
  ers_dm_wr_resp #(
      .MAX_WR(MAX_WR)
  ) u_resp (
      .clk          (clk),
      .rst          (rst),
      .push         (ago && need_trk[ag]),
      .push_chan    (ag),
      .push_needs_b (!drop[ag]),
      .push_cmd_last(bq_cmd_last[ag]),
      .push_slot    (bq_slot[ag]),
      .trk_space    (trk_space),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .wrdone       (wrdone)
  );

  // ---------------------------------------------------------------- W order list
  logic wq_valid;
  logic wq_pop;
  logic [WQ_W-1:0] wq_data;
  logic [WQ_CW-1:0] wq_count_unused;
  logic [WCHAN_W-1:0] h_chan;
  logic [4:0] h_blen;
  logic [JOB_W-1:0] h_slot;
  logic h_skip;

  ers_fifo #(
      .W    (WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(wq_push),
      .wr_ready(wq_space),
      .wr_data ({ag, bq_blen[ag], bq_slot[ag], drop[ag]}),
      .rd_valid(wq_valid),
      .rd_ready(wq_pop),
      .rd_data (wq_data),
      .count   (wq_count_unused)
  );

  assign {h_chan, h_blen, h_slot, h_skip} = wq_data;

  // ---------------------------------------------------------------- W engine
  // The head of the W order list is read straight away when no burst is under way; a burst
  // in progress reads one beat per cycle, and the next head is loaded with its last beat.
  logic cur_valid_q;
  logic [WCHAN_W-1:0] cur_chan_q;
  logic [4:0] cur_left_q;  // beats of the burst not yet read from the buffer
  logic [JOB_W-1:0] cur_slot_q;
  logic use_head;  // no burst under way: the head is the one to read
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
  logic [WF_CW-1:0] wf_count;
  logic wf_space_unused;  // never full: reads are issued against its room
  logic wf_valid;
  logic wf_pop;
  logic w_mid_q;  // a W burst is under way
  logic [OST_W-1:0] aw_open_q;  // AW handshakes minus W bursts started
  logic w_start;
  logic [DW+BW-1:0] p_buf;

  assign use_head  = !cur_valid_q;
  assign r_chan    = use_head ? h_chan : cur_chan_q;
  assign r_left    = use_head ? h_blen : cur_left_q;
  assign r_slot    = use_head ? h_slot : cur_slot_q;
  assign credit_ok = ((WF_CW + 1)'(wf_count) + (WF_CW + 1)'(p_valid) < (WF_CW + 1)'(WF_DEPTH));
  assign rd_go     = credit_ok && (use_head ? (wq_valid && !h_skip) : 1'b1);
  assign rd_last   = rd_go && (r_left == 5'd1);
  assign wq_pop    = wq_valid && (use_head ? (h_skip || rd_go) : rd_last);
  assign skip_blen = h_blen;

  always_comb begin
    for (int c = 0; c < N_C; c++) begin
      rd_beat[c] = rd_go && (r_chan == WCHAN_W'(c));
      skip[c]    = wq_pop && h_skip && (h_chan == WCHAN_W'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cur_valid_q <= 1'b0;
    end else if (use_head) begin
      cur_valid_q <= rd_go && !rd_last;
    end else if (rd_last) begin
      cur_valid_q <= wq_pop && !h_skip;
    end
  end

  always_ff @(posedge clk) begin
    if (use_head ? rd_go : (rd_last && wq_pop)) begin
      cur_chan_q <= h_chan;
      cur_left_q <= use_head ? h_blen - 5'd1 : h_blen;
      cur_slot_q <= h_slot;
    end else if (rd_go) begin
      cur_left_q <= cur_left_q - 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) p_valid <= 1'b0;
    else p_valid <= rd_go;
  end

  // WSTRB is cleared for a burst of a job that failed after its AW.
  always_ff @(posedge clk) begin
    if (rd_go) begin
      p_chan <= r_chan;
      p_last <= (r_left == 5'd1);
      p_kill <= KILL_MASK[r_chan] && failed[r_slot];
    end
  end

  assign p_buf = buf_data[p_chan];

  ers_fifo #(
      .W    (DW + BW + 1),
      .DEPTH(WF_DEPTH)
  ) u_wf (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(p_valid),
      .wr_ready(wf_space_unused),
      .wr_data ({p_kill ? {BW{1'b0}} : p_buf[DW+BW-1:DW], p_buf[DW-1:0], p_last}),
      .rd_valid(wf_valid),
      .rd_ready(wf_pop),
      .rd_data ({m_axi_wstrb, m_axi_wdata, m_axi_wlast}),
      .count   (wf_count)
  );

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
      aw_open_q <= aw_open_q + OST_W'(m_axi_awvalid && m_axi_awready) - OST_W'(w_start);
    end
  end
endmodule
