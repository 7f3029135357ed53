// ers_qm_bind: checkers bound into the queue manager. Valid/ready protocol of every handshake
// of ers_qm (its command, data and job outputs and the descriptor data input), one-hot grants
// of its three arbiters, and the job table, order, credit, prefetch, lock and parity
// invariants of ers_qm_chk (job fails of the datapath among them).

bind ers_qm ers_chk_vr #(
    .W   (ers_pkg::STREAM_W + ers_pkg::JOB_W + ers_pkg::ADDR_W + ers_pkg::LEN_W),
    .NAME("ers_qm.rdcmd")
) u_chk_rdcmd (
    .clk    (clk),
    .rst    (rst),
    .valid  (rdcmd.valid),
    .ready  (rdcmd.ready),
    .payload({rdcmd.stream, rdcmd.slot, rdcmd.addr, rdcmd.len})
);

bind ers_qm ers_chk_vr #(
    .W   (AXI_DW + 4),
    .NAME("ers_qm.desc_rd")
) u_chk_desc_rd (
    .clk    (clk),
    .rst    (rst),
    .valid  (desc_rd.valid),
    .ready  (desc_rd.ready),
    .payload({desc_rd.data, desc_rd.resp, desc_rd.first, desc_rd.last})
);

bind ers_qm ers_chk_vr #(
    .W   (ers_pkg::JOB_W + ers_pkg::ADDR_W + ers_pkg::LEN_W),
    .NAME("ers_qm.data_wcmd")
) u_chk_data_wcmd (
    .clk    (clk),
    .rst    (rst),
    .valid  (data_wcmd.valid),
    .ready  (data_wcmd.ready),
    .payload({data_wcmd.slot, data_wcmd.addr, data_wcmd.len})
);

bind ers_qm ers_chk_vr #(
    .W   (ers_pkg::JOB_W + ers_pkg::ADDR_W + ers_pkg::LEN_W),
    .NAME("ers_qm.status_wcmd")
) u_chk_status_wcmd (
    .clk    (clk),
    .rst    (rst),
    .valid  (status_wcmd.valid),
    .ready  (status_wcmd.ready),
    .payload({status_wcmd.slot, status_wcmd.addr, status_wcmd.len})
);

bind ers_qm ers_chk_vr #(
    .W   (ers_pkg::JOB_W + ers_pkg::ADDR_W + ers_pkg::LEN_W),
    .NAME("ers_qm.cpl_wcmd")
) u_chk_cpl_wcmd (
    .clk    (clk),
    .rst    (rst),
    .valid  (cpl_wcmd.valid),
    .ready  (cpl_wcmd.ready),
    .payload({cpl_wcmd.slot, cpl_wcmd.addr, cpl_wcmd.len})
);

bind ers_qm ers_chk_vr #(
    .W   (AXI_DW + $clog2(AXI_DW / 8) + 2),
    .NAME("ers_qm.cpl_wdata")
) u_chk_cpl_wdata (
    .clk    (clk),
    .rst    (rst),
    .valid  (cpl_wdata.valid),
    .ready  (cpl_wdata.ready),
    .payload({cpl_wdata.data, cpl_wdata.nbytes, cpl_wdata.last})
);

bind ers_qm ers_chk_vr #(
    .W   ($bits(ers_pkg::job_t)),
    .NAME("ers_qm.job")
) u_chk_job (
    .clk    (clk),
    .rst    (rst),
    .valid  (job.valid),
    .ready  (job.ready),
    .payload(job.job)
);

bind ers_qm_disp ers_chk_onehot #(
    .N   (N_QUEUES),
    .NAME("ers_qm.wrr")
) u_chk_wrr (
    .clk  (clk),
    .rst  (rst),
    .req  (elig),
    .grant(grant)
);

bind ers_qm_fetch ers_chk_onehot #(
    .N   (N_QUEUES),
    .NAME("ers_qm.fetch_arb")
) u_chk_fetch_arb (
    .clk  (clk),
    .rst  (rst),
    .req  (arb_req),
    .grant(arb_grant)
);

bind ers_qm_cpl ers_chk_onehot #(
    .N   (ers_pkg::N_JOBS),
    .NAME("ers_qm.cpl_arb")
) u_chk_cpl_arb (
    .clk  (clk),
    .rst  (rst),
    .req  (arb_req),
    .grant(arb_grant)
);

bind ers_qm ers_qm_chk #(
    .N_QUEUES  (N_QUEUES),
    .N_PROFILES(N_PROFILES)
) u_qm_chk (
    .clk         (clk),
    .rst         (rst),
    .busy        (u_jobtab.busy),
    .info_vld    (u_jobtab.info_vld),
    .rd_pend     (u_jobtab.rd_pend),
    .wr_pend     (u_jobtab.wr_pend),
    .out_seen    (u_jobtab.out_seen),
    .rec_seen    (u_jobtab.rec_seen),
    .wait_mask   (u_jobtab.wait_mask),
    .qidx        (u_jobtab.qidx),
    .failed      (u_jobtab.failed),
    .acquired    (u_jobtab.acquired),
    .finished    (u_jobtab.finished),
    .status      (u_jobtab.status),
    .perr_valid  (perr.valid),
    .perr_job    (perr.job),
    .perr_slot   (perr.slot),
    .jf_valid    (jobfail.valid),
    .jf_slot     (jobfail.slot),
    .jf_status   (jobfail.status),
    .wb_err_valid(wrdone.err),
    .wb_err_slot (wrdone.err_slot),
    .wb_err_chan (wrdone.err_chan),
    .pf_rep_valid(perr_out.valid[0]),
    .pf_rep_job  (perr_out.job[0]),
    .info_valid  (info_valid),
    .info_status (info.status),
    .info_ram    (info.ram),
    .cpl_entry   (cpl_info.entry),
    .ev_rd_v     (u_jobtab.ev_rd_v),
    .ev_rd_slot  (u_jobtab.ev_rd_slot),
    .ev_wr_v     (u_jobtab.ev_wr_v),
    .ev_wr_slot  (u_jobtab.ev_wr_slot),
    .ev_od_v     (u_jobtab.ev_od_v),
    .ev_od_slot  (u_jobtab.ev_od_slot),
    .ev_rec_v    (u_jobtab.ev_rec_v),
    .ev_rec_slot (u_jobtab.ev_rec_slot),
    .alloc_valid (alloc_valid),
    .alloc_slot  (alloc_slot),
    .alloc_queue (alloc_queue),
    .cancel_valid(cancel_valid),
    .cancel_slot (cancel_slot),
    .cancel_queue(u_disp.d2_q),
    .prof_wait   (u_disp.pw_valid),
    .q_aborting  (q_aborting),
    .cpl_take    (cpl_take),
    .cpl_slot    (cpl_slot),
    .cq_size     (cq_size),
    .cq_head     (cq_head),
    .cq_tail     (cq_tail),
    .cq_reset    (cq_reset),
    .land_v      (u_cpl.ld_v),
    .land_q      (u_cpl.ld_q),
    .if_valid    (u_cpl.if_valid),
    .pf_count    (pf_count),
    .pf_inflight (pf_inflight),
    .desc_beat   (u_fetch.beat),
    .fq_valid    (u_fetch.fq_rd_valid),
    .desc_last   (desc_rd.last),
    .desc_final  (u_fetch.final_beat && u_fetch.last_desc && !u_fetch.a_flush),
    .fcmd_take   (u_fetch.take),
    .fcmd_addr   (u_fetch.fcmd_addr),
    .fcmd_len    (u_fetch.fcmd_len),
    .fcmd_idx    (u_fetch.fptr[u_fetch.f_q]),
    .fcmd_size   (sq_size[u_fetch.f_q]),
    .acq_valid   (prof_lock.acq_valid),
    .acq_prof    (prof_lock.acq_prof),
    .prof_state  (prof.state),
    .eng_idle    (eng_idle)
);
