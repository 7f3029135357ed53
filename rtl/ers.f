// Etna-RS source list: packages, interfaces, common cells, units, top level.
common/ers_pkg.sv
common/ers_reg_pkg.sv
common/ers_sym_if.sv
common/ers_synd_if.sv
common/ers_kes_if.sv
common/ers_loc_if.sv
common/ers_errata_if.sv
common/ers_dec_if.sv
common/ers_rec_if.sv
common/ers_job_if.sv
common/ers_jobstat_if.sv
common/ers_rdcmd_if.sv
common/ers_rddata_if.sv
common/ers_rddone_if.sv
common/ers_wrcmd_if.sv
common/ers_wrdata_if.sv
common/ers_wrdone_if.sv
common/ers_evt_if.sv
common/ers_regbus_if.sv
common/ers_prof_if.sv
common/ers_fifo.sv
common/ers_skid.sv
common/ers_rr_arb.sv
common/ers_wrr_arb.sv
common/ers_sync2.sv
common/ers_rst_sync.sv
common/ers_cdc_handshake.sv
common/ers_ram_1r1w.sv
common/ers_ram_1p.sv
common/ers_clk_gate.sv
common/ers_regbus_err.sv
regs/ers_regs_axil.sv
regs/ers_regs_file.sv
regs/ers_regs.sv
enc/ers_enc_coef.sv
enc/ers_enc.sv
ers_top.sv
