// ers_top_bind: binds the AXI4 and AXI4-Lite protocol checkers to the ports of ers_top, with
// the limits of the instance's parameters (outstanding bursts) and of ers_pkg (read streams and
// write channels as IDs). Each checker is disabled while its domain's reset input is low.
// ers_chk_parity watches the collected parity error reports and the injection broadcast.
bind ers_top ers_chk_axi4 #(
    .DW      (AXI_DW),
    .MAX_RD  (AXI_MAX_RD),
    .MAX_WR  (AXI_MAX_WR),
    .N_RD_IDS(ers_pkg::N_RD_STREAMS),
    .N_WR_IDS(ers_pkg::N_WR_CHANS)
) u_chk_axi4 (
    .clk    (core_clk),
    .rst    (!core_rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock (m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock (m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);

bind ers_top ers_chk_axil u_chk_axil (
    .clk    (reg_clk),
    .rst    (!reg_rst_n),
    .awaddr (s_axil_awaddr),
    .awprot (s_axil_awprot),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .araddr (s_axil_araddr),
    .arprot (s_axil_arprot),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);

// No parity error report without an injection, on the collected reports of every RAM.
bind ers_top ers_chk_parity #(
    .N(ers_pkg::N_PAR_RAMS)
) u_chk_parity (
    .clk       (clk),
    .rst       (rst),
    .inj       (par_inj),
    .perr_valid(perr.valid),
    .perr_job  (perr.job)
);
