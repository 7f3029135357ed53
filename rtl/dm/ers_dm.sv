// ers_dm: data mover of Etna-RS: AXI4 read engine with reorder buffer, AXI4 write engine with
// B tracking, in-order output merge and byte packer, status-record gatherer.
// Read: rdcmd commands are split into INCR bursts (<= 16 beats, no 4 KB crossing, ARID =
// stream), at most AXI_MAX_RD outstanding, each with a reorder-buffer slot; consumers read
// their stream in command order; rddone per command. Write: three channels (AWID = data,
// status, completion) realigned to the destination; a burst is issued once its beats are
// written or promised by the packer, at most AXI_MAX_WR outstanding, wrdone per command after
// its B responses, a data or status burst's error response on wrdone at once. Output:
// codewords of each job from enc_in or dec_in in the job order given by `order`, packed to bytes
// on the data channel; status records gathered on the status channel; out_done per job.
// Latency (cycles): R handshake to consumer beat 3; merge input beat to the W beat it completes
// 3. Copy-0 reads are paced by the data not yet written out (read pacing below).
// Throughput: R and W one beat per cycle each, one AR and one AW per cycle, P (GF(2^8)) or
// AXI_DW/8 (GF(2^10), P x 10 bits a beat) output bytes per cycle.
// Handshakes: valid/ready on every stream, AXI4 on the manager port; CACHE 0011, PROT 000,
// LOCK 0, SIZE = bus width, BURST INCR.
// Parity: perr entry 0 reports a reorder-buffer beat read for its consumer that failed its
// check (one cycle after the RAM read's data), entries 1-3 a burst-buffer beat read for W
// (one cycle after it enters the W FIFO with WSTRB = 0); registered pulses.
module ers_dm #(
    parameter int AXI_DW = 128,  // AXI data width
    parameter int AXI_MAX_RD = 16,  // reads outstanding
    parameter int AXI_MAX_WR = 8,  // writes outstanding
    parameter int P = 16,  // symbol lanes
    parameter int T_MAX = 16,  // correctable symbols (profile interface sizing)
    parameter int N_PROFILES = 8
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,  // parity injection (monitor)
    ers_perr_if.src perr,  // 0 reorder buffer, 1-3 write burst buffers (data, records, entries)
    // AXI4 manager: write address
    output logic [ers_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [ers_pkg::ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    // AXI4 manager: write data
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_DW/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    // AXI4 manager: write response
    input logic [ers_pkg::AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    // AXI4 manager: read address
    output logic [ers_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic [ers_pkg::ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    // AXI4 manager: read data
    input logic [ers_pkg::AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    // read commands, read data per stream, read completions
    ers_rdcmd_if.dst rdcmd,
    ers_rddata_if.src desc_rd,
    ers_rddata_if.src bmp_rd,
    ers_rddata_if.src copy0_rd,
    ers_rddata_if.src copy1_rd,
    ers_rddata_if.src copy2_rd,
    ers_rddone_if.src rddone,
    // write commands, completion-entry bytes, write completions
    ers_wrcmd_if.dst data_wcmd,
    ers_wrcmd_if.dst status_wcmd,
    ers_wrcmd_if.dst cpl_wcmd,
    ers_wrdata_if.dst cpl_wdata,
    ers_wrdone_if.src wrdone,
    // failed job slots
    ers_jobstat_if.mon jobstat,
    // job order, codeword streams, status records, profiles
    ers_job_if.dst order,
    ers_sym_if.dst enc_in,
    ers_sym_if.dst dec_in,
    ers_rec_if.dst rec,
    ers_prof_if.user prof,
    // last codeword of a job has passed the merge
    ers_evt_if.src out_done,
    // read pacing: read-ahead allowance control (register block) and its status
    input logic pace_fixed,
    input logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_fixed_bytes,
    output logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_allow,
    output logic [ers_reg_pkg::PACE_LAT_W-1:0] pace_lat
);
  import ers_pkg::*;

  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT = 3'b000;

  if (AXI_DW != 32 && AXI_DW != 64 && AXI_DW != 128 && AXI_DW != 256) begin : g_bad_param0
    $fatal(1, "ers_dm: AXI_DW must be 32, 64, 128 or 256");
  end
  if (T_MAX < 1 || prof.T_MAX != T_MAX) begin : g_bad_param1
    $fatal(1, "ers_dm: T_MAX must be at least 1 and match the profile interface");
  end

  assign m_axi_awsize  = 3'($clog2(AXI_DW / 8));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_arsize  = 3'($clog2(AXI_DW / 8));
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  localparam int BEAT_LG = $clog2(AXI_DW / 8);
  localparam int PB_W = BEAT_LG + 5;  // command bytes of one burst

  logic                  pace_hold;  // read pacing: no copy-0 burst is scheduled
  logic [      PB_W-1:0] c0_bytes;  // command bytes of the copy-0 burst granted, or 0
  logic [     JOB_W-1:0] c0_slot;  // job slot of the copy-0 burst presented
  logic                  w_tag_data;  // the beat on W is a data channel beat
  logic [     JOB_W-1:0] w_tag_slot;  // its job slot
  logic                  rob_perr_valid;  // reorder buffer: a word read failed its parity check
  logic [PAR_ADDR_W-1:0] rob_perr_addr;
  logic                  rob_perr_job;
  logic [     JOB_W-1:0] rob_perr_slot;
  logic [N_WR_CHANS-1:0] wb_perr_valid;  // burst buffers, by write channel
  logic [PAR_ADDR_W-1:0] wb_perr_addr;
  logic [N_WR_CHANS-1:0] wb_perr_job;
  logic [     JOB_W-1:0] wb_perr_slot;

  // ---------------------------------------------------------------- read engine
  ers_dm_rd #(
      .DW    (AXI_DW),
      .MAX_RD(AXI_MAX_RD)
  ) u_rd (
      .clk          (clk),
      .rst          (rst),
      .par_inj      (par_inj),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .rdcmd        (rdcmd),
      .desc_rd      (desc_rd),
      .bmp_rd       (bmp_rd),
      .copy0_rd     (copy0_rd),
      .copy1_rd     (copy1_rd),
      .copy2_rd     (copy2_rd),
      .rddone       (rddone),
      .failed       (jobstat.failed),
      .copy0_hold   (pace_hold),
      .copy0_bytes  (c0_bytes),
      .copy0_slot   (c0_slot),
      .perr_valid   (rob_perr_valid),
      .perr_addr    (rob_perr_addr),
      .perr_job     (rob_perr_job),
      .perr_slot    (rob_perr_slot)
  );

  // ---------------------------------------------------------------- output merge and packer
  logic                         mg_valid;
  logic                         mg_ready;
  logic [     P-1:0][SYM_W-1:0] mg_sym;
  logic [     P-1:0]            mg_lane_vld;
  logic                         mg_sof;
  logic                         mg_eof;
  logic [PROF_W-1:0]            mg_prof;
  logic                         mg_discard;
  logic                         mg_last_cw;
  logic                         prom_valid;
  logic [ CWB_W-1:0]            prom_bytes;

  ers_wrdata_if #(
      .DW(AXI_DW)
  ) data_wdata (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdata_if #(
      .DW(AXI_DW)
  ) status_wdata (
      .clk(clk),
      .rst(rst)
  );

  ers_dm_merge #(
      .P(P)
  ) u_merge (
      .clk         (clk),
      .rst         (rst),
      .order       (order),
      .enc_in      (enc_in),
      .dec_in      (dec_in),
      .out_valid   (mg_valid),
      .out_ready   (mg_ready),
      .out_sym     (mg_sym),
      .out_lane_vld(mg_lane_vld),
      .out_sof     (mg_sof),
      .out_eof     (mg_eof),
      .out_prof    (mg_prof),
      .out_discard (mg_discard),
      .out_last_cw (mg_last_cw),
      .out_done    (out_done)
  );

  ers_dm_pack #(
      .P         (P),
      .DW        (AXI_DW),
      .N_PROFILES(N_PROFILES)
  ) u_pack (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (mg_valid),
      .in_ready   (mg_ready),
      .in_sym     (mg_sym),
      .in_lane_vld(mg_lane_vld),
      .in_sof     (mg_sof),
      .in_eof     (mg_eof),
      .in_prof    (mg_prof),
      .in_discard (mg_discard),
      .in_last_cw (mg_last_cw),
      .prof       (prof),
      .out        (data_wdata),
      .prom_valid (prom_valid),
      .prom_bytes (prom_bytes)
  );

  ers_dm_gather #(
      .DW(AXI_DW)
  ) u_gather (
      .clk(clk),
      .rst(rst),
      .rec   (rec),
      .failed(jobstat.failed),
      .out   (status_wdata)
  );

  // ---------------------------------------------------------------- read pacing
  // Copy-0 bursts are held at the read scheduler while the exact count of bytes between the
  // scheduler and the write port reaches the limit of the job being read: K codewords of its
  // input bytes plus the read-ahead allowance, from the copy-0 read latency measured on AR and
  // R (ers_dm_pace).
  ers_dm_pace #(
      .AXI_DW    (AXI_DW),
      .AXI_MAX_RD(AXI_MAX_RD),
      .N_PROFILES(N_PROFILES)
  ) u_pace (
      .clk             (clk),
      .rst             (rst),
      .c0_bytes        (c0_bytes),
      .c0_slot         (c0_slot),
      .pace_hold       (pace_hold),
      .c0_cmd          (rdcmd.valid && rdcmd.ready && (rdcmd.stream == RS_COPY0)),
      .c0_cmd_slot     (rdcmd.slot),
      .ord_fire        (order.valid && order.ready),
      .ord_slot        (order.job.slot),
      .ord_encode      (order.job.opcode == OP_ENCODE),
      .ord_rebuild     (order.job.opcode == OP_REBUILD),
      .ord_prof        (order.job.prof),
      .prof_cw_bytes   (prof.cw_bytes),
      .prof_msg_bytes  (prof.msg_bytes),
      .prof_nk         (prof.nk),
      .out_done_valid  (out_done.valid),
      .out_done_slot   (out_done.slot),
      .failed          (jobstat.failed),
      .data_w          (m_axi_wvalid && m_axi_wready && w_tag_data),
      .data_w_slot     (w_tag_slot),
      .wstrb           (m_axi_wstrb),
      .arid            (m_axi_arid),
      .arvalid         (m_axi_arvalid),
      .arready         (m_axi_arready),
      .rid             (m_axi_rid),
      .rvalid          (m_axi_rvalid),
      .rready          (m_axi_rready),
      .rlast           (m_axi_rlast),
      .pace_fixed      (pace_fixed),
      .pace_fixed_bytes(pace_fixed_bytes),
      .pace_allow      (pace_allow),
      .pace_lat        (pace_lat)
  );

  // ---------------------------------------------------------------- write engine
  ers_dm_wr #(
      .DW    (AXI_DW),
      .MAX_WR(AXI_MAX_WR)
  ) u_wr (
      .clk            (clk),
      .rst            (rst),
      .par_inj        (par_inj),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .data_wcmd      (data_wcmd),
      .data_wdata     (data_wdata),
      .status_wcmd    (status_wcmd),
      .status_wdata   (status_wdata),
      .cpl_wcmd       (cpl_wcmd),
      .cpl_wdata      (cpl_wdata),
      .data_prom_valid(prom_valid),
      .data_prom_bytes(prom_bytes),
      .wrdone         (wrdone),
      .failed         (jobstat.failed),
      .w_data         (w_tag_data),
      .w_slot         (w_tag_slot),
      .perr_valid     (wb_perr_valid),
      .perr_addr      (wb_perr_addr),
      .perr_job       (wb_perr_job),
      .perr_slot      (wb_perr_slot)
  );

  // ---------------------------------------------------------------- parity error reports
  // Entry 0: reorder buffer; entries 1 + c: the burst buffer of write channel c (data, status
  // records, completion entries), in ers_pkg::par_ram_e order. All are registers. The unit
  // synthesized on its own has the interface's default of one entry: the reorder buffer's only.
  assign perr.valid[0] = rob_perr_valid;
  assign perr.addr[0]  = rob_perr_addr;
  assign perr.job[0]   = rob_perr_job;
  assign perr.slot[0]  = rob_perr_slot;

  if (perr.N == 1 + N_WR_CHANS) begin : g_wb_perr
    for (genvar c = 0; c < N_WR_CHANS; c++) begin : g_chan
      assign perr.valid[1+c] = wb_perr_valid[c];
      assign perr.addr[1+c]  = wb_perr_addr;
      assign perr.job[1+c]   = wb_perr_job[c];
      assign perr.slot[1+c]  = wb_perr_slot;
    end
  end else if (perr.N == 1) begin : g_wb_perr_alone
    logic unused_wb_perr;
    assign unused_wb_perr = ^{wb_perr_valid, wb_perr_addr, wb_perr_job, wb_perr_slot};
  end else begin : g_bad_param2
    $fatal(1, "ers_dm: perr must have one entry for the reorder buffer and one per write channel");
  end
endmodule
