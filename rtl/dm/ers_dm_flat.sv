// ers_dm_flat: the data mover (ers_dm) with the signals of its interfaces as plain ports, for
// synthesis and timing of the unit on its own (make synth UNIT=ers_dm_flat) with the parameters
// of any configuration. A unit synthesized alone with interface ports takes the interfaces'
// default parameters (128-bit data, 16 lanes), which the data mover refuses in the other
// configurations; here the interfaces are instantiated with the unit's parameters, as in the
// top level, and perr has its four entries. The profile table's ports are the fields that the
// data mover reads (field, codeword and message bytes); the other fields are tied to zero.
// Not part of the engine's top level. Latency and handshakes: those of ers_dm.
module ers_dm_flat #(
    parameter int AXI_DW = 128,  // AXI data width
    parameter int AXI_MAX_RD = 16,  // reads outstanding
    parameter int AXI_MAX_WR = 8,  // writes outstanding
    parameter int P = 16,  // symbol lanes
    parameter int T_MAX = 16,  // correctable symbols
    parameter int N_PROFILES = 8,
    localparam int BW = AXI_DW / 8,
    localparam int NB_W = $clog2(BW) + 1,  // byte count of a byte-stream beat
    localparam int N_PERR = 1 + ers_pkg::N_WR_CHANS,
    localparam int ID_W = ers_pkg::AXI_ID_W,
    localparam int A_W = ers_pkg::ADDR_W,
    localparam int J_W = ers_pkg::JOB_W,
    localparam int SYM_W = ers_pkg::SYM_W,
    localparam int CWB_W = ers_pkg::CWB_W
) (
    input logic clk,
    input logic rst,
    input ers_pkg::par_inj_t par_inj,
    // parity error reports: reorder buffer, burst buffers of the three write channels
    output logic [N_PERR-1:0] perr_valid,
    output logic [N_PERR-1:0][ers_pkg::PAR_ADDR_W-1:0] perr_addr,
    output logic [N_PERR-1:0] perr_job,
    output logic [N_PERR-1:0][J_W-1:0] perr_slot,
    // AXI4 manager
    output logic [ID_W-1:0] m_axi_awid,
    output logic [A_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [BW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [ID_W-1:0] m_axi_arid,
    output logic [A_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    // read commands
    input logic rdcmd_valid,
    output logic rdcmd_ready,
    input ers_pkg::rd_stream_e rdcmd_stream,
    input logic [J_W-1:0] rdcmd_slot,
    input logic [A_W-1:0] rdcmd_addr,
    input logic [ers_pkg::LEN_W-1:0] rdcmd_len,
    // read data per stream (desc, bitmap, copy 0..2)
    output logic [ers_pkg::N_RD_STREAMS-1:0] rd_valid,
    input logic [ers_pkg::N_RD_STREAMS-1:0] rd_ready,
    output logic [ers_pkg::N_RD_STREAMS-1:0][AXI_DW-1:0] rd_data,
    output logic [ers_pkg::N_RD_STREAMS-1:0][1:0] rd_resp,
    output logic [ers_pkg::N_RD_STREAMS-1:0] rd_perr,
    output logic [ers_pkg::N_RD_STREAMS-1:0] rd_first,
    output logic [ers_pkg::N_RD_STREAMS-1:0] rd_last,
    output logic [ers_pkg::N_RD_STREAMS-1:0][J_W-1:0] rd_slot,
    // read completions
    output logic rddone_valid,
    output ers_pkg::rd_stream_e rddone_stream,
    output logic [J_W-1:0] rddone_slot,
    output logic [1:0] rddone_resp,
    // write commands (data, status, completion)
    input logic [ers_pkg::N_WR_CHANS-1:0] wcmd_valid,
    output logic [ers_pkg::N_WR_CHANS-1:0] wcmd_ready,
    input logic [ers_pkg::N_WR_CHANS-1:0][J_W-1:0] wcmd_slot,
    input logic [ers_pkg::N_WR_CHANS-1:0][A_W-1:0] wcmd_addr,
    input logic [ers_pkg::N_WR_CHANS-1:0][ers_pkg::LEN_W-1:0] wcmd_len,
    // completion-entry bytes
    input logic cpl_wdata_valid,
    output logic cpl_wdata_ready,
    input logic [AXI_DW-1:0] cpl_wdata_data,
    input logic [NB_W-1:0] cpl_wdata_nbytes,
    input logic cpl_wdata_last,
    // write completions and write errors
    output logic wrdone_valid,
    output ers_pkg::wr_chan_e wrdone_chan,
    output logic [J_W-1:0] wrdone_slot,
    output logic [1:0] wrdone_resp,
    output logic wrdone_err,
    output ers_pkg::wr_chan_e wrdone_err_chan,
    output logic [J_W-1:0] wrdone_err_slot,
    output logic [1:0] wrdone_err_resp,
    // failed job slots
    input logic [ers_pkg::N_JOBS-1:0] failed,
    // job order
    input logic order_valid,
    output logic order_ready,
    input ers_pkg::job_t order_job,
    // codeword streams: index 0 the encoder's codewords, 1 the decoder's
    input logic [1:0] cw_valid,
    output logic [1:0] cw_ready,
    input logic [1:0][P-1:0][SYM_W-1:0] cw_sym,
    input logic [1:0][P-1:0] cw_era,
    input logic [1:0][P-1:0] cw_lane_vld,
    input logic [1:0] cw_sof,
    input logic [1:0] cw_eof,
    input ers_pkg::cw_ctx_t [1:0] cw_ctx,
    // status records
    input logic rec_valid,
    output logic rec_ready,
    input ers_pkg::status_rec_t rec_rec,
    input ers_pkg::cw_ctx_t rec_ctx,
    // profile table: the fields that the data mover reads
    input ers_pkg::prof_cfg_t [N_PROFILES-1:0] prof_cfg,
    input logic [N_PROFILES-1:0][CWB_W-1:0] prof_cw_bytes,
    input logic [N_PROFILES-1:0][CWB_W-1:0] prof_msg_bytes,
    // last codeword of a job has passed the merge
    output logic out_done_valid,
    output logic [J_W-1:0] out_done_slot,
    // read pacing
    input logic pace_fixed,
    input logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_fixed_bytes,
    output logic [ers_reg_pkg::PACE_BYTES_W-1:0] pace_allow,
    output logic [ers_reg_pkg::PACE_LAT_W-1:0] pace_lat
);
  import ers_pkg::*;

  localparam int N_S = N_RD_STREAMS;
  localparam int N_C = N_WR_CHANS;

  // ---------------------------------------------------------------- interfaces
  ers_perr_if #(
      .N(N_PERR)
  ) perr (
      .clk(clk),
      .rst(rst)
  );
  ers_rdcmd_if rdcmd (
      .clk(clk),
      .rst(rst)
  );
  ers_rddata_if #(
      .DW(AXI_DW)
  ) rd[N_S] (
      .clk(clk),
      .rst(rst)
  );
  ers_rddone_if rddone (
      .clk(clk),
      .rst(rst)
  );
  ers_wrcmd_if wcmd[N_C] (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdata_if #(
      .DW(AXI_DW)
  ) cpl_wdata (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdone_if wrdone (
      .clk(clk),
      .rst(rst)
  );
  ers_jobstat_if jobstat (
      .clk(clk),
      .rst(rst)
  );
  ers_job_if order (
      .clk(clk),
      .rst(rst)
  );
  ers_sym_if #(
      .P(P)
  ) cw[2] (
      .clk(clk),
      .rst(rst)
  );
  ers_rec_if rec_in (
      .clk(clk),
      .rst(rst)
  );
  ers_evt_if out_done (
      .clk(clk),
      .rst(rst)
  );
  ers_prof_if #(
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) prof (
      .clk(clk),
      .rst(rst)
  );

  // ---------------------------------------------------------------- ports to interfaces
  assign perr_valid = perr.valid;
  assign perr_addr = perr.addr;
  assign perr_job = perr.job;
  assign perr_slot = perr.slot;

  assign rdcmd.valid = rdcmd_valid;
  assign rdcmd_ready = rdcmd.ready;
  assign rdcmd.stream = rdcmd_stream;
  assign rdcmd.slot = rdcmd_slot;
  assign rdcmd.addr = rdcmd_addr;
  assign rdcmd.len = rdcmd_len;

  for (genvar s = 0; s < N_S; s++) begin : g_rd
    assign rd_valid[s] = rd[s].valid;
    assign rd[s].ready = rd_ready[s];
    assign rd_data[s]  = rd[s].data;
    assign rd_resp[s]  = rd[s].resp;
    assign rd_perr[s]  = rd[s].perr;
    assign rd_first[s] = rd[s].first;
    assign rd_last[s]  = rd[s].last;
    assign rd_slot[s]  = rd[s].slot;
  end

  assign rddone_valid  = rddone.valid;
  assign rddone_stream = rddone.stream;
  assign rddone_slot   = rddone.slot;
  assign rddone_resp   = rddone.resp;

  for (genvar c = 0; c < N_C; c++) begin : g_wcmd
    assign wcmd[c].valid = wcmd_valid[c];
    assign wcmd_ready[c] = wcmd[c].ready;
    assign wcmd[c].slot  = wcmd_slot[c];
    assign wcmd[c].addr  = wcmd_addr[c];
    assign wcmd[c].len   = wcmd_len[c];
  end

  assign cpl_wdata.valid = cpl_wdata_valid;
  assign cpl_wdata_ready = cpl_wdata.ready;
  assign cpl_wdata.data = cpl_wdata_data;
  assign cpl_wdata.nbytes = cpl_wdata_nbytes;
  assign cpl_wdata.last = cpl_wdata_last;

  assign wrdone_valid = wrdone.valid;
  assign wrdone_chan = wrdone.chan;
  assign wrdone_slot = wrdone.slot;
  assign wrdone_resp = wrdone.resp;
  assign wrdone_err = wrdone.err;
  assign wrdone_err_chan = wrdone.err_chan;
  assign wrdone_err_slot = wrdone.err_slot;
  assign wrdone_err_resp = wrdone.err_resp;

  assign jobstat.failed = failed;

  assign order.valid = order_valid;
  assign order_ready = order.ready;
  assign order.job = order_job;

  for (genvar i = 0; i < 2; i++) begin : g_cw
    assign cw[i].valid    = cw_valid[i];
    assign cw_ready[i]    = cw[i].ready;
    assign cw[i].sym      = cw_sym[i];
    assign cw[i].era      = cw_era[i];
    assign cw[i].lane_vld = cw_lane_vld[i];
    assign cw[i].sof      = cw_sof[i];
    assign cw[i].eof      = cw_eof[i];
    assign cw[i].ctx      = cw_ctx[i];
  end

  assign rec_in.valid     = rec_valid;
  assign rec_ready        = rec_in.ready;
  assign rec_in.rec       = rec_rec;
  assign rec_in.ctx       = rec_ctx;

  assign out_done_valid   = out_done.valid;
  assign out_done_slot    = out_done.slot;

  // Profile fields the data mover does not read: tied to zero.
  assign prof.state       = '0;
  assign prof.cfg         = prof_cfg;
  assign prof.nk          = '0;
  assign prof.pad         = '0;
  assign prof.beats       = '0;
  assign prof.enc_beats   = '0;
  assign prof.cw_bytes    = prof_cw_bytes;
  assign prof.msg_bytes   = prof_msg_bytes;
  assign prof.bmp_bytes   = '0;
  assign prof.syn_scale0  = '0;
  assign prof.syn_step    = '0;
  assign prof.pos_top     = '0;
  assign prof.chien_off   = '0;
  assign prof.forney0     = '0;
  assign prof.forney_step = '0;
  assign prof.gen         = '0;
  assign prof.acq_valid   = 1'b0;
  assign prof.acq_prof    = '0;
  assign prof.rel_valid   = 1'b0;
  assign prof.rel_prof    = '0;

  // ---------------------------------------------------------------- the unit
  ers_dm #(
      .AXI_DW    (AXI_DW),
      .AXI_MAX_RD(AXI_MAX_RD),
      .AXI_MAX_WR(AXI_MAX_WR),
      .P         (P),
      .T_MAX     (T_MAX),
      .N_PROFILES(N_PROFILES)
  ) u_dm (
      .clk             (clk),
      .rst             (rst),
      .par_inj         (par_inj),
      .perr            (perr),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .rdcmd           (rdcmd),
      .desc_rd         (rd[RS_DESC]),
      .bmp_rd          (rd[RS_BITMAP]),
      .copy0_rd        (rd[RS_COPY0]),
      .copy1_rd        (rd[RS_COPY1]),
      .copy2_rd        (rd[RS_COPY2]),
      .rddone          (rddone),
      .data_wcmd       (wcmd[WC_DATA]),
      .status_wcmd     (wcmd[WC_STATUS]),
      .cpl_wcmd        (wcmd[WC_CPL]),
      .cpl_wdata       (cpl_wdata),
      .wrdone          (wrdone),
      .jobstat         (jobstat),
      .order           (order),
      .enc_in          (cw[0]),
      .dec_in          (cw[1]),
      .rec             (rec_in),
      .prof            (prof),
      .out_done        (out_done),
      .pace_fixed      (pace_fixed),
      .pace_fixed_bytes(pace_fixed_bytes),
      .pace_allow      (pace_allow),
      .pace_lat        (pace_lat)
  );
endmodule
