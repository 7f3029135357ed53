// Etna-RS source list: packages, interfaces, common cells, units, top level.
common/ers_pkg.sv
common/ers_reg_pkg.sv
era/ers_era_pkg.sv
rbd/ers_rbd_pkg.sv
qm/ers_qm_pkg.sv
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
common/ers_qmmon_if.sv
common/ers_perr_if.sv
common/ers_plist_if.sv
common/ers_jobfail_if.sv
common/ers_credit.sv
common/ers_fifo.sv
common/ers_skid.sv
common/ers_rr_arb.sv
common/ers_wrr_arb.sv
common/ers_sync2.sv
common/ers_rst_sync.sv
common/ers_cdc_handshake.sv
common/ers_ram_rf_macro.sv
common/ers_ram_sp_macro.sv
common/ers_ram_par.sv
common/ers_ram_1r1w.sv
common/ers_ram_1p.sv
common/ers_clk_gate.sv
common/ers_regbus_err.sv
common/ers_fork.sv
regs/ers_regs_axil.sv
regs/ers_regs_file.sv
regs/ers_regs.sv
enc/ers_enc_coef.sv
enc/ers_enc.sv
qm/ers_qm_cpl.sv
qm/ers_qm_disp.sv
qm/ers_qm_fetch.sv
qm/ers_qm_issue.sv
qm/ers_qm_jobtab.sv
qm/ers_qm_mul.sv
qm/ers_qm_regs.sv
qm/ers_qm.sv
dm/ers_dm_burst.sv
dm/ers_dm_gather.sv
dm/ers_dm_merge.sv
dm/ers_dm_pack.sv
dm/ers_dm_rd.sv
dm/ers_dm_rd_gen.sv
dm/ers_dm_rd_list.sv
dm/ers_dm_rob.sv
dm/ers_dm_wr.sv
dm/ers_dm_wr_chan.sv
dm/ers_dm_wr_resp.sv
dm/ers_dm_pace.sv
dm/ers_dm.sv
dm/ers_dm_flat.sv
rc/ers_rc_bmsel.sv
rc/ers_rc_ctrl.sv
rc/ers_rc_list.sv
rc/ers_rc_out.sv
rc/ers_rc_ring.sv
rc/ers_rc_unpack.sv
rc/ers_rc_vote.sv
rc/ers_rc.sv
prof/ers_prof_eng.sv
prof/ers_prof_gen.sv
prof/ers_prof.sv
syn/ers_syn_cell.sv
syn/ers_syn.sv
era/ers_era_bld.sv
era/ers_era_cap.sv
era/ers_era_mod.sv
era/ers_era_rb.sv
era/ers_era.sv
rbd/ers_rbd_pos.sv
rbd/ers_rbd_const.sv
rbd/ers_rbd_mac.sv
rbd/ers_rbd_rows.sv
rbd/ers_rbd.sv
kes/ers_kes_bank.sv
kes/ers_kes_pe.sv
kes/ers_kes.sv
csee/ers_csee_cmul.sv
csee/ers_csee_coef.sv
csee/ers_csee_lane.sv
csee/ers_gf_inv_rom.sv
csee/ers_csee_dscan.sv
csee/ers_csee_efifo.sv
csee/ers_csee.sv
cbuf/ers_cbuf_arb_ch.sv
cbuf/ers_cbuf_arb.sv
cbuf/ers_cbuf_ewr.sv
cbuf/ers_cbuf_fill.sv
cbuf/ers_cbuf_out.sv
cbuf/ers_cbuf_rel.sv
cbuf/ers_cbuf.sv
dbg/ers_dbg_cnt.sv
dbg/ers_dbg_occ.sv
dbg/ers_dbg_tap.sv
dbg/ers_dbg_trace.sv
dbg/ers_dbg_inj.sv
dbg/ers_dbg_halt.sv
dbg/ers_dbg_pconst.sv
dbg/ers_dbg_regs.sv
dbg/ers_dbg.sv
ers_top.sv
