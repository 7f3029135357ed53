// ers_dm_rd: AXI4 read engine of the data mover: command intake, burst scheduling, AR channel
// and the reorder buffer (ers_dm_rob) with its consumer ports.
// Commands are queued per stream (queues that never refuse one); the data-stream commands are also
// listed in arrival order, which is the jobs' dispatch order: the head of that list names the
// current job, and only data bursts of the current job are scheduled (a later job starts when every
// burst of the earlier job's commands is issued). The bursts of the current job's streams (and the
// descriptor stream, at any time) are interleaved round robin, one per cycle at most, each needing
// a free slot and room under the stream's cap; a rebuild job's position list (at the order list's
// head) is granted whole before its copy streams. A command of a failed job is cut: no more bursts,
// one dummy entry closes it (data consumers see their last beat, QM its rddone). A job is failed
// here from the queue manager's jobstat or from the cycle after one of its data beats answered
// SLVERR or DECERR (kept until the queue manager's failed flag of the slot falls), so a read error
// cuts the rest of the job without waiting for the command's end. Latency: a command at the FIFO
// head gives its first AR two cycles later (AR leaves through a skid buffer). Throughput: one AR
// per cycle; R every cycle (the slots bound the outstanding reads to MAX_RD). Read pacing: while
// copy0_hold is high no copy-0 burst is scheduled (a cut, which issues nothing, still is);
// copy0_bytes gives the command bytes of each copy-0 burst scheduled, copy0_slot the job slot of
// the copy-0 burst presented. Parity: the reorder buffer's report (perr_*, a registered pulse per
// failing beat read for a consumer; ers_dm_rob).
module ers_dm_rd #(
    parameter int DW = 128,  // AXI data width
    parameter int MAX_RD = 16,  // reads outstanding = reorder-buffer slots
    localparam int N_S = ers_pkg::N_RD_STREAMS,
    localparam int BEAT_LG = $clog2(DW / 8)
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    // AXI4 AR channel
    output logic [ers_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic [ers_pkg::ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    // AXI4 R channel
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [ers_pkg::AXI_ID_W-1:0] m_axi_rid,
    input logic [DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    // read commands (queue manager)
    ers_rdcmd_if.dst rdcmd,
    // read data per stream
    ers_rddata_if.src desc_rd,
    ers_rddata_if.src bmp_rd,
    ers_rddata_if.src copy0_rd,
    ers_rddata_if.src copy1_rd,
    ers_rddata_if.src copy2_rd,
    // command completions
    ers_rddone_if.src rddone,
    // failed job slots (queue manager)
    input logic [ers_pkg::N_JOBS-1:0] failed,
    // read pacing (ers_dm): no copy-0 burst is scheduled while held; the command bytes of
    // each one scheduled, and the job slot of the one presented
    input logic copy0_hold,
    output logic [BEAT_LG+4:0] copy0_bytes,
    output logic [ers_pkg::JOB_W-1:0] copy0_slot,
    // parity error of a reorder-buffer word read (ers_dm_rob)
    output logic perr_valid,
    output logic [ers_pkg::PAR_ADDR_W-1:0] perr_addr,
    output logic perr_job,
    output logic [ers_pkg::JOB_W-1:0] perr_slot
);
  import ers_pkg::*;

  // Command lengths kept: a data command is at most count x codeword bytes of its job (below
  // 2^(CW_IDX_W + CWB_W), the queue manager's length width), a descriptor fetch at most
  // PF_DEPTH descriptors; the higher length bits of rdcmd are zero (bound checker).
  localparam int DATA_CL_W = CW_IDX_W + CWB_W;
  localparam int DESC_CL_MIN = $clog2(ers_qm_pkg::PF_DEPTH * DESC_BYTES + 1);
  localparam int DESC_CL_W = (DESC_CL_MIN > BEAT_LG + 4) ? DESC_CL_MIN : BEAT_LG + 4;
  // Command queues deep enough that no command is ever refused, so that one stream's queue
  // never holds a command of another stream at rdcmd (the queue manager's output register):
  // a data stream has at most one command per job slot (a slot is reused only after every
  // command of its job has completed), the descriptor stream at most the queue manager's
  // fetch commands outstanding, and the order list every data command of every slot.
  localparam int DATA_CMD_DEPTH = N_JOBS;
  localparam int DESC_CMD_DEPTH = ers_qm_pkg::FQ_DEPTH;
  localparam int ORD_DEPTH = N_JOBS * (N_S - 1);  // data commands in arrival order
  localparam int ORD_W = STREAM_W + JOB_W;
  localparam int DONE_W = 3;  // finished commands not yet popped from the order list

  if ((8 << BEAT_LG) != DW || DW < 32) begin : g_bad_param0
    $fatal(1, "ers_dm_rd: DW must be a power of two of at least 32");
  end
  if (int'(RS_DESC) != 0) begin : g_bad_param1
    $fatal(1, "ers_dm_rd: the descriptor stream must be stream 0");
  end
  if (ers_qm_pkg::XLEN_W > DATA_CL_W || DATA_CL_W > LEN_W) begin : g_bad_param2
    $fatal(1, "ers_dm_rd: the data command length width must hold the queue manager's lengths");
  end

  // ---------------------------------------------------------------- command intake
  logic [N_S-1:0] cf_wr_ready;
  logic [N_S-1:0] cf_wr;
  logic [N_S-1:0] cf_valid;
  logic [N_S-1:0] cf_pop;
  logic ord_wr_ready;
  logic ord_valid;
  logic ord_pop;
  logic [ORD_W-1:0] ord_data;
  logic [$clog2(ORD_DEPTH+1)-1:0] ord_count_unused;
  logic [STREAM_W-1:0] ord_stream;
  logic [JOB_W-1:0] cur_slot;
  logic cmd_fire;
  logic cmd_is_data;
  logic len_hi_unused;  // length bits above the data commands' width: zero

  // Ready only when every queue has room: a registered condition, independent of the payload.
  // With the depths above the queues never fill, so ready stays high (bound checker).
  assign rdcmd.ready = (&cf_wr_ready) && ord_wr_ready;
  assign cmd_fire    = rdcmd.valid && rdcmd.ready;
  assign cmd_is_data = (rdcmd.stream != RS_DESC);
  assign len_hi_unused = ^rdcmd.len[LEN_W-1:DATA_CL_W];

  always_comb begin
    for (int s = 0; s < N_S; s++) begin
      cf_wr[s] = cmd_fire && (rdcmd.stream == rd_stream_e'(s));
    end
  end

  ers_fifo #(
      .W    (ORD_W),
      .DEPTH(ORD_DEPTH)
  ) u_ord (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(cmd_fire && cmd_is_data),
      .wr_ready(ord_wr_ready),
      .wr_data ({rdcmd.stream, rdcmd.slot}),
      .rd_valid(ord_valid),
      .rd_ready(ord_pop),
      .rd_data (ord_data),
      .count   (ord_count_unused)
  );

  assign {ord_stream, cur_slot} = ord_data;

  // ---------------------------------------------------------------- per-stream generators
  logic [N_S-1:0] g_valid;
  logic [ADDR_W-BEAT_LG-1:0] g_addr[N_S];
  logic [4:0] g_blen[N_S];
  logic [N_S-1:0] g_first;
  logic [N_S-1:0] g_last;
  logic [JOB_W-1:0] g_slot[N_S];
  logic [BEAT_LG+4:0] g_bytes[N_S];
  logic [N_S-1:0] g_take;
  logic [N_S-1:0] g_cut;
  logic err_beat_valid;
  logic [JOB_W-1:0] err_beat_slot;
  logic [N_JOBS-1:0] err_fail;  // slot had a data beat with an error response
  logic [N_JOBS-1:0] failed_q;  // failed, one cycle late: its fall clears err_fail
  logic [N_JOBS-1:0] cut_slot;
  logic [N_S-1:0] g_done;

  for (genvar s = 0; s < N_S; s++) begin : g_gen
    localparam bit IS_DESC = (s == int'(RS_DESC));
    localparam int CMD_DEPTH = IS_DESC ? DESC_CMD_DEPTH : DATA_CMD_DEPTH;
    localparam int CL_W = IS_DESC ? DESC_CL_W : DATA_CL_W;
    localparam int CMD_W = ADDR_W + CL_W + JOB_W;
    logic [CMD_W-1:0] cf_data;
    logic [ADDR_W-1:0] c_addr;
    logic [CL_W-1:0] c_len;
    logic [JOB_W-1:0] c_slot;
    logic [$clog2(CMD_DEPTH+1)-1:0] cf_count_unused;

    ers_fifo #(
        .W    (CMD_W),
        .DEPTH(CMD_DEPTH)
    ) u_cf (
        .clk     (clk),
        .rst     (rst),
        .wr_valid(cf_wr[s]),
        .wr_ready(cf_wr_ready[s]),
        .wr_data ({rdcmd.addr, rdcmd.len[CL_W-1:0], rdcmd.slot}),
        .rd_valid(cf_valid[s]),
        .rd_ready(cf_pop[s]),
        .rd_data (cf_data),
        .count   (cf_count_unused)
    );

    assign {c_addr, c_len, c_slot} = cf_data;

    ers_dm_rd_gen #(
        .BEAT_LG(BEAT_LG),
        .CL_W   (CL_W)
    ) u_gen (
        .clk      (clk),
        .rst      (rst),
        .cmd_valid(cf_valid[s]),
        .cmd_pop  (cf_pop[s]),
        .cmd_addr (c_addr),
        .cmd_len  (c_len),
        .cmd_slot (c_slot),
        .valid    (g_valid[s]),
        .addr     (g_addr[s]),
        .blen     (g_blen[s]),
        .first    (g_first[s]),
        .last     (g_last[s]),
        .slot     (g_slot[s]),
        .bytes    (g_bytes[s]),
        .take     (g_take[s]),
        .cut      (g_cut[s]),
        .done     (g_done[s])
    );
  end

  // ---------------------------------------------------------------- order list of data commands
  // done_q[s] counts commands of data stream s that have ended and are still in the order
  // list; the head pops when its stream has one, which moves the current job on.
  logic [DONE_W-1:0] done_q[N_S];

  assign ord_pop = ord_valid && (done_q[ord_stream] != '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < N_S; s++) done_q[s] <= '0;
    end else begin
      for (int s = 0; s < N_S; s++) begin
        done_q[s] <= done_q[s] + DONE_W'(g_done[s] && (s != int'(RS_DESC)))
                     - DONE_W'(ord_pop && (ord_stream == STREAM_W'(s)));
      end
    end
  end

  // ---------------------------------------------------------------- burst scheduler
  logic [N_S-1:0] list_full;
  logic [N_S-1:0] dummy_pend;
  logic free_any;
  logic [N_S-1:0] sreq;
  logic [N_S-1:0] sgrant;
  logic [STREAM_W-1:0] sg;
  logic ar_ready;  // the AR skid buffer has room (a register)
  logic sgo;
  logic s_cut;
  logic c0_paced;  // the copy-0 stream's next burst is held by the read pacing
  logic list_first;  // the current job's position list is not yet all granted

  // A rebuild job's position list is the only data command that the queue manager issues ahead
  // of its job's copy-0 command, and the job's first codeword needs the whole list: while the
  // order list's head is a bitmap-stream command whose bursts are not all granted (done_q of
  // the bitmap stream still 0), the copy streams of the job request nothing. A bitmap command
  // that follows the copies (an erasure bitmap) reaches the head only after every copy command
  // of its job has ended, so it holds nothing back. The list's last burst is granted in the
  // cycle its done pulses; the copies may be granted from the next cycle.
  assign list_first = ord_valid && (ord_stream == STREAM_W'(RS_BITMAP))
                      && (done_q[RS_BITMAP] == '0);

  always_comb begin
    for (int s = 0; s < N_S; s++) begin
      logic is_data;
      logic is_copy;
      logic in_job;
      is_data = (s != int'(RS_DESC));
      is_copy = (s == int'(RS_COPY0)) || (s == int'(RS_COPY1)) || (s == int'(RS_COPY2));
      in_job = !is_data || (ord_valid && (g_slot[s] == cur_slot));
      g_cut[s] = is_data && cut_slot[g_slot[s]];
      sreq[s] = g_valid[s] && in_job && !list_full[s] && ar_ready
                && (g_cut[s] || (free_any && !dummy_pend[s]))
                && !(s == int'(RS_COPY0) && c0_paced)
                && !(is_copy && list_first);
    end
  end

  // A data stream's cut is cut_slot of its slot (g_cut), read here from cut_slot directly.
  assign c0_paced = copy0_hold && !cut_slot[g_slot[RS_COPY0]];

  ers_rr_arb #(
      .N(N_S)
  ) u_sched_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (sreq),
      .accept(1'b1),
      .grant (sgrant)
  );

  always_comb begin
    sg = '0;
    for (int s = 0; s < N_S; s++) begin
      if (sgrant[s]) sg = STREAM_W'(s);
    end
  end

  assign sgo    = (sgrant != '0);
  assign s_cut  = g_cut[sg];
  assign g_take = sgrant;
  assign copy0_bytes = (sgrant[RS_COPY0] && !s_cut) ? g_bytes[RS_COPY0] : '0;
  assign copy0_slot = g_slot[RS_COPY0];

  // AR through a skid buffer: ARREADY reaches no scheduling logic.
  ers_skid #(
      .W(AXI_ID_W + ADDR_W + 8)
  ) u_ar_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (sgo && !s_cut),
      .in_ready (ar_ready),
      .in_data  ({AXI_ID_W'(sg), g_addr[sg], {BEAT_LG{1'b0}}, 8'(g_blen[sg] - 5'd1)}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  // ---------------------------------------------------------------- reorder buffer
  ers_dm_rob #(
      .DW    (DW),
      .MAX_RD(MAX_RD)
  ) u_rob (
      .clk           (clk),
      .rst           (rst),
      .par_inj       (par_inj),
      .alloc_valid   (sgo),
      .alloc_stream  (sg),
      .alloc_blen_m1 (4'(g_blen[sg] - 5'd1)),
      .alloc_first   (g_first[sg]),
      .alloc_last    (g_last[sg] || s_cut),
      .alloc_dummy   (s_cut),
      .alloc_jslot   (g_slot[sg]),
      .failed        (failed),
      .list_full     (list_full),
      .dummy_pend    (dummy_pend),
      .free_any      (free_any),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .desc_rd       (desc_rd),
      .bmp_rd        (bmp_rd),
      .copy0_rd      (copy0_rd),
      .copy1_rd      (copy1_rd),
      .copy2_rd      (copy2_rd),
      .rddone        (rddone),
      .err_beat_valid(err_beat_valid),
      .err_beat_slot (err_beat_slot),
      .perr_valid    (perr_valid),
      .perr_addr     (perr_addr),
      .perr_job      (perr_job),
      .perr_slot     (perr_slot)
  );

  // The error's rddone follows the error beat, and the queue manager frees the slot (its failed
  // flag falls) only after every read of the job has completed, so the flag lives from the
  // error beat to the fall of failed and never reaches the slot's next job.
  always_ff @(posedge clk) begin
    if (rst) begin
      err_fail <= '0;
      failed_q <= '0;
    end else begin
      failed_q <= failed;
      for (int j = 0; j < N_JOBS; j++) begin
        if (err_beat_valid && err_beat_slot == JOB_W'(j)) err_fail[j] <= 1'b1;
        else if (failed_q[j] && !failed[j]) err_fail[j] <= 1'b0;
      end
    end
  end

  assign cut_slot = failed | err_fail;
endmodule
