// ers_rc_bind: binds ers_rc_chk into every ers_rc instance.
bind ers_rc ers_rc_chk #(
    .P(P),
    .AXI_DW(AXI_DW),
    .N_PROFILES(N_PROFILES),
    .N_SLOTS(N_SLOTS)
) u_ers_rc_chk (
    .clk(clk),
    .rst(rst),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job(job.job),
    .order_valid(order.valid),
    .order_ready(order.ready),
    .order_job(order.job),
    .rd_valid({bmp_rd.valid, copy2_rd.valid, copy1_rd.valid, copy0_rd.valid}),
    .rd_ready({bmp_rd.ready, copy2_rd.ready, copy1_rd.ready, copy0_rd.ready}),
    .rd_payload({
      {bmp_rd.data, bmp_rd.resp, bmp_rd.first, bmp_rd.last, bmp_rd.slot},
      {copy2_rd.data, copy2_rd.resp, copy2_rd.first, copy2_rd.last, copy2_rd.slot},
      {copy1_rd.data, copy1_rd.resp, copy1_rd.first, copy1_rd.last, copy1_rd.slot},
      {copy0_rd.data, copy0_rd.resp, copy0_rd.first, copy0_rd.last, copy0_rd.slot}
    }),
    .rd_first({bmp_rd.first, copy2_rd.first, copy1_rd.first, copy0_rd.first}),
    .rd_last({bmp_rd.last, copy2_rd.last, copy1_rd.last, copy0_rd.last}),
    .rd_slot({bmp_rd.slot, copy2_rd.slot, copy1_rd.slot, copy0_rd.slot}),
    .rd_ahead({
      u_bmp_ring.ahead || u_list.rd_ready,
      g_copy[2].u_ring.ahead,
      g_copy[1].u_ring.ahead,
      g_copy[0].u_ring.ahead
    }),
    .bmp_ring_ready(u_bmp_ring.rd_ready),
    .lst_ready(u_list.rd_ready),
    .cur_slot(u_ctrl.c_slot),
    .next_slot(u_ctrl.jb_slot_q),
    .dec_valid(dec_out.valid),
    .dec_ready(dec_out.ready),
    .dec_beat({dec_out.sym, dec_out.era, dec_out.lane_vld, dec_out.sof, dec_out.eof}),
    .dec_ctx(dec_out.ctx),
    .enc_valid(enc_out.valid),
    .enc_ready(enc_out.ready),
    .enc_beat({enc_out.sym, enc_out.era, enc_out.lane_vld, enc_out.sof, enc_out.eof}),
    .enc_ctx(enc_out.ctx),
    .plist_valid(plist.valid),
    .plist_ready(plist.ready),
    .plist_last(plist.last),
    .plist_slot(plist.slot),
    .prof_state(prof.state),
    .prof_beats(prof.beats),
    .prof_enc_beats(prof.enc_beats),
    .run(u_ctrl.run_q),
    .run_prof(u_ctrl.c_prof)
);
