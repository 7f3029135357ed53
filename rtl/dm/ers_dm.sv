// ers_dm: data mover of Etna-RS: AXI4 read engine with reorder buffer, AXI4 write engine with
// B tracking, in-order output merge and byte packer, status-record gatherer.
// Read: rdcmd commands are split into INCR bursts (<= 16 beats, no 4 KB crossing, ARID =
// stream), at most AXI_MAX_RD outstanding, each with a reorder-buffer slot; consumers read
// their stream in command order; rddone per command. Write: three channels (AWID = data,
// status, completion) realigned to the destination; a burst is issued once its beats are
// written or promised by the packer, at most AXI_MAX_WR outstanding, wrdone per command after
// its B responses. Output: codewords of each job from enc_in or dec_in in the job order given
// by `order`, packed to bytes on the data channel; status records gathered on the status
// channel; out_done per job.
// Latency (cycles): R handshake to consumer beat 3; merge input beat to the W beat it completes
// 3. Copy-0 reads are paced by the data not yet written out (read pacing below).
// Throughput: R and W one beat per cycle each, one AR and one AW per cycle, 16 (GF(2^8))
// output bytes per cycle.
// Handshakes: valid/ready on every stream, AXI4 on the manager port; CACHE 0011, PROT 000,
// LOCK 0, SIZE = bus width, BURST INCR.
module ers_dm #(
    parameter int AXI_DW = 128,  // AXI data width
    parameter int AXI_MAX_RD = 16,  // reads outstanding
    parameter int AXI_MAX_WR = 8,  // writes outstanding
    parameter int P = 16,  // symbol lanes
    parameter int T_MAX = 16,  // correctable symbols (profile interface sizing)
    parameter int N_PROFILES = 8
) (
    input  logic                                      clk,
    input  logic                                      rst,
    // AXI4 manager: write address
    output logic              [ers_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic              [  ers_pkg::ADDR_W-1:0] m_axi_awaddr,
    output logic              [                  7:0] m_axi_awlen,
    output logic              [                  2:0] m_axi_awsize,
    output logic              [                  1:0] m_axi_awburst,
    output logic                                      m_axi_awlock,
    output logic              [                  3:0] m_axi_awcache,
    output logic              [                  2:0] m_axi_awprot,
    output logic                                      m_axi_awvalid,
    input  logic                                      m_axi_awready,
    // AXI4 manager: write data
    output logic              [           AXI_DW-1:0] m_axi_wdata,
    output logic              [         AXI_DW/8-1:0] m_axi_wstrb,
    output logic                                      m_axi_wlast,
    output logic                                      m_axi_wvalid,
    input  logic                                      m_axi_wready,
    // AXI4 manager: write response
    input  logic              [ers_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic              [                  1:0] m_axi_bresp,
    input  logic                                      m_axi_bvalid,
    output logic                                      m_axi_bready,
    // AXI4 manager: read address
    output logic              [ers_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic              [  ers_pkg::ADDR_W-1:0] m_axi_araddr,
    output logic              [                  7:0] m_axi_arlen,
    output logic              [                  2:0] m_axi_arsize,
    output logic              [                  1:0] m_axi_arburst,
    output logic                                      m_axi_arlock,
    output logic              [                  3:0] m_axi_arcache,
    output logic              [                  2:0] m_axi_arprot,
    output logic                                      m_axi_arvalid,
    input  logic                                      m_axi_arready,
    // AXI4 manager: read data
    input  logic              [ers_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic              [           AXI_DW-1:0] m_axi_rdata,
    input  logic              [                  1:0] m_axi_rresp,
    input  logic                                      m_axi_rlast,
    input  logic                                      m_axi_rvalid,
    output logic                                      m_axi_rready,
    // read commands, read data per stream, read completions
           ers_rdcmd_if.dst                           rdcmd,
           ers_rddata_if.src                          desc_rd,
           ers_rddata_if.src                          bmp_rd,
           ers_rddata_if.src                          copy0_rd,
           ers_rddata_if.src                          copy1_rd,
           ers_rddata_if.src                          copy2_rd,
           ers_rddone_if.src                          rddone,
    // write commands, completion-entry bytes, write completions
           ers_wrcmd_if.dst                           data_wcmd,
           ers_wrcmd_if.dst                           status_wcmd,
           ers_wrcmd_if.dst                           cpl_wcmd,
           ers_wrdata_if.dst                          cpl_wdata,
           ers_wrdone_if.src                          wrdone,
    // failed job slots
           ers_jobstat_if.mon                         jobstat,
    // job order, codeword streams, status records, profiles
           ers_job_if.dst                             order,
           ers_sym_if.dst                             enc_in,
           ers_sym_if.dst                             dec_in,
           ers_rec_if.dst                             rec,
           ers_prof_if.user                           prof,
    // last codeword of a job has passed the merge
           ers_evt_if.src                             out_done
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

  logic       pace_hold;  // read pacing: no copy-0 burst is scheduled
  logic [4:0] c0_beats;  // beats of the copy-0 burst scheduled in this cycle, or 0

  // ---------------------------------------------------------------- read engine
  ers_dm_rd #(
      .DW    (AXI_DW),
      .MAX_RD(AXI_MAX_RD)
  ) u_rd (
      .clk          (clk),
      .rst          (rst),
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
      .copy0_beats  (c0_beats)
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
      .rec(rec),
      .out(status_wdata)
  );

  // ---------------------------------------------------------------- read pacing
  // The write port is the engine's narrowest point (a codeword's data and its status record
  // take more W beats than its data take R beats). Copy-0 reads are held back while the copy-0
  // beats read and not yet written out on the data channel reach four codewords of the
  // profile last promised by the packer (of 256 bytes before the first promise), so that the
  // backlog stays in memory and not in the engine. The hold acts at the read engine's burst
  // scheduler, not at the AR port: a held burst is not yet scheduled, so a job that fails or is
  // aborted while its copy-0 reads are held is cut there, and the other read streams are
  // scheduled meanwhile. The count rises by a copy-0 burst's beats when it is scheduled and is
  // approximate (R and W beats of one job differ by the alignments); it is cleared after
  // PACE_IDLE cycles without a data W beat or a scheduled copy-0 burst, so a hold never
  // outlasts the data ahead of it, and a job's first reads, whose data reach the write port
  // only after the pipeline's latency, are not cleared from the count before their W beats
  // come. W beats are matched to their channel through the AW order, which W follows.
  localparam int PACE_CW2 = 8;  // twice the codewords read ahead of the write port (4)
  localparam int PACE_IDLE = 64;  // cycles without a data W beat that clear the count
  localparam int BEAT_LG = $clog2(AXI_DW / 8);
  localparam int PC_W = CWB_W + 3;  // pace count and limit, in bus beats
  localparam int PI_W = $clog2(PACE_IDLE + 1);
  localparam int AWQ_DEPTH = AXI_MAX_WR + 2;  // AWs whose W burst is not complete

  logic                           aw_fire;
  logic                           w_fire;
  logic                           data_w;  // a W beat of the data channel
  logic [               PC_W-1:0] pace_q;  // copy-0 read beats not yet written out, approximately
  logic [               PC_W-1:0] pace_lim_q;
  logic [               PC_W-1:0] pace_inc;
  logic [                 PC_W:0] pace_sum;
  logic [               PI_W-1:0] idle_q;  // cycles since a data W beat, copy-0 burst or clear
  logic                           pace_clear;
  logic [               PC_W+3:0] pace_lim_x2;  // twice the limit in bytes
  logic [               PC_W-1:0] pace_lim_nx;
  logic                           awq_head_data;
  logic                           awq_valid;
  logic                           awq_ready_unused;  // never full: AWs outstanding <= AXI_MAX_WR
  logic [$clog2(AWQ_DEPTH+1)-1:0] awq_count_unused;

  assign aw_fire   = m_axi_awvalid && m_axi_awready;
  assign w_fire    = m_axi_wvalid && m_axi_wready;
  assign pace_hold = (pace_q >= pace_lim_q);

  ers_fifo #(
      .W    (1),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(aw_fire),
      .wr_ready(awq_ready_unused),
      .wr_data (m_axi_awid == AXI_ID_W'(WC_DATA)),
      .rd_valid(awq_valid),
      .rd_ready(w_fire && m_axi_wlast),
      .rd_data (awq_head_data),
      .count   (awq_count_unused)
  );

  assign data_w = w_fire && awq_valid && awq_head_data;
  assign pace_clear = (idle_q == PI_W'(PACE_IDLE - 1)) && !data_w;
  assign pace_inc = PC_W'(c0_beats);
  assign pace_lim_x2 = (PC_W + 4)'(prom_bytes) * (PC_W + 4)'(PACE_CW2);
  assign pace_lim_nx = PC_W'(pace_lim_x2 >> (BEAT_LG + 1));
  assign pace_sum = {1'b0, pace_q} + {1'b0, pace_inc} - (PC_W + 1)'(data_w);

  always_ff @(posedge clk) begin
    if (rst) begin
      pace_q     <= '0;
      idle_q     <= '0;
      pace_lim_q <= PC_W'((256 * PACE_CW2 / 2) >> BEAT_LG);
    end else begin
      // Held at zero from below: the data W beats of an encode job outnumber its R beats.
      if (pace_clear) pace_q <= pace_inc;
      else if (!pace_sum[PC_W]) pace_q <= pace_sum[PC_W-1:0];
      // The idle count restarts after each clear too, so that a hold can never outlast
      // PACE_IDLE cycles without a data W beat, whatever the codeword sizes (no copy-0 burst
      // is scheduled during a hold). It restarts at each copy-0 burst, so that the beats of a
      // job's first reads are not cleared while they are still on their way to the write port.
      if (data_w || pace_clear || pace_inc != '0) idle_q <= '0;
      else if (idle_q != PI_W'(PACE_IDLE)) idle_q <= idle_q + PI_W'(1);
      if (prom_valid) pace_lim_q <= pace_lim_nx;
    end
  end

  // ---------------------------------------------------------------- write engine
  ers_dm_wr #(
      .DW    (AXI_DW),
      .MAX_WR(AXI_MAX_WR)
  ) u_wr (
      .clk            (clk),
      .rst            (rst),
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
      .failed         (jobstat.failed)
  );
endmodule
