// ers_regs_bind: binds the register block's AXI4-Lite side checker into ers_regs_axil.
bind ers_regs_axil ers_regs_chk u_regs_chk (
    .clk      (reg_clk),
    .rst      (reg_rst),
    .state    (state),
    .core_down(core_down),
    .req_send (state == ST_SEND && !core_down && req_ready),
    .rsp_valid(rsp_valid),
    .rsp_err  (rsp_err_q),
    .cur_we   (cur_we),
    .awready  (awready_q),
    .wready   (wready_q),
    .arready  (arready_q),
    .aw_hs    (aw_hs),
    .w_hs     (w_hs),
    .ar_hs    (ar_hs),
    .take_wr  (take_write),
    .take_rd  (take_read),
    .bvalid   (bvalid_q),
    .rvalid   (rvalid_q)
);
