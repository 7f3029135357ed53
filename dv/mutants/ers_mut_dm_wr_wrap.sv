// ers_mut_dm_wr_wrap: flat-port harness around ers_dm_wr for the equivalence check of a mutant
// (eqy needs a top level without interface ports). It only wires the write engine's command,
// byte-stream and completion interfaces to ports; it adds no logic.
// Latency: none (wires). Handshakes: those of ers_dm_wr, unchanged.
module ers_mut_dm_wr_wrap #(
    parameter int DW = 32,  // AXI data width
    parameter int MAX_WR = 4,  // writes outstanding
    localparam int BW = DW / 8,
    localparam int NBW = $clog2(DW / 8) + 1,
    localparam int N_C = ers_pkg::N_WR_CHANS
) (
    input  logic                                      clk,
    input  logic                                      rst,
    // AXI4 AW channel
    output logic              [ers_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic              [  ers_pkg::ADDR_W-1:0] m_axi_awaddr,
    output logic              [                  7:0] m_axi_awlen,
    output logic                                      m_axi_awvalid,
    input  logic                                      m_axi_awready,
    // AXI4 W channel
    output logic              [               DW-1:0] m_axi_wdata,
    output logic              [               BW-1:0] m_axi_wstrb,
    output logic                                      m_axi_wlast,
    output logic                                      m_axi_wvalid,
    input  logic                                      m_axi_wready,
    // AXI4 B channel
    input  logic              [ers_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic              [                  1:0] m_axi_bresp,
    input  logic                                      m_axi_bvalid,
    output logic                                      m_axi_bready,
    // write commands per channel (data, status records, completion entries)
    input  logic              [              N_C-1:0] wcmd_valid,
    output logic              [              N_C-1:0] wcmd_ready,
    input  logic              [   ers_pkg::JOB_W-1:0] wcmd_slot    [N_C],
    input  logic              [  ers_pkg::ADDR_W-1:0] wcmd_addr    [N_C],
    input  logic              [   ers_pkg::LEN_W-1:0] wcmd_len     [N_C],
    // byte streams per channel
    input  logic              [              N_C-1:0] wdata_valid,
    output logic              [              N_C-1:0] wdata_ready,
    input  logic              [               DW-1:0] wdata_data   [N_C],
    input  logic              [              NBW-1:0] wdata_nbytes [N_C],
    input  logic              [              N_C-1:0] wdata_last,
    // bytes promised on the data channel by the byte packer
    input  logic                                      prom_valid,
    input  logic              [   ers_pkg::CWB_W-1:0] prom_bytes,
    // command completions
    output logic                                      wrdone_valid,
    output ers_pkg::wr_chan_e                         wrdone_chan,
    output logic              [   ers_pkg::JOB_W-1:0] wrdone_slot,
    output logic              [                  1:0] wrdone_resp,
    // failed job slots
    input  logic              [  ers_pkg::N_JOBS-1:0] failed,
    // channel and job slot of the beat on W
    output logic                                      w_data,
    output logic              [   ers_pkg::JOB_W-1:0] w_slot
);
  if (N_C != 3) begin : g_bad_param0
    $fatal(1, "ers_mut_dm_wr_wrap: three write channels expected");
  end

  ers_wrcmd_if wcmd[N_C] (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdata_if #(
      .DW(DW)
  ) wdata[N_C] (
      .clk(clk),
      .rst(rst)
  );
  ers_wrdone_if wrdone (
      .clk(clk),
      .rst(rst)
  );

  for (genvar c = 0; c < N_C; c++) begin : g_chan
    assign wcmd[c].valid   = wcmd_valid[c];
    assign wcmd[c].slot    = wcmd_slot[c];
    assign wcmd[c].addr    = wcmd_addr[c];
    assign wcmd[c].len     = wcmd_len[c];
    assign wcmd_ready[c]   = wcmd[c].ready;
    assign wdata[c].valid  = wdata_valid[c];
    assign wdata[c].data   = wdata_data[c];
    assign wdata[c].nbytes = wdata_nbytes[c];
    assign wdata[c].last   = wdata_last[c];
    assign wdata_ready[c]  = wdata[c].ready;
  end
  assign wrdone_valid = wrdone.valid;
  assign wrdone_chan  = wrdone.chan;
  assign wrdone_slot  = wrdone.slot;
  assign wrdone_resp  = wrdone.resp;

  ers_dm_wr #(
      .DW    (DW),
      .MAX_WR(MAX_WR)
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
      .data_wcmd      (wcmd[0]),
      .data_wdata     (wdata[0]),
      .status_wcmd    (wcmd[1]),
      .status_wdata   (wdata[1]),
      .cpl_wcmd       (wcmd[2]),
      .cpl_wdata      (wdata[2]),
      .data_prom_valid(prom_valid),
      .data_prom_bytes(prom_bytes),
      .wrdone         (wrdone),
      .failed         (failed),
      .w_data         (w_data),
      .w_slot         (w_slot)
  );
endmodule
