// ers_dbg_bind: binds ers_dbg_chk into every ers_dbg instance.
bind ers_dbg ers_dbg_chk #(
    .N_SLOTS(N_SLOTS)
) u_dbg_chk (
    .clk          (clk),
    .rst          (rst),
    .gate_arm     (u_halt.arm),
    .halted       (u_halt.halted),
    .rel_in_valid (rel_in.valid),
    .rel_in_ready (rel_in.ready),
    .rel_in_sof   (rel_in.sof),
    .rel_out_valid(rel_out.valid),
    .rel_out_ready(rel_out.ready),
    .dec_seq      (u_halt.dec_seq),
    .rel_seq      (u_halt.rel_seq),
    .halt_seq     (u_halt.halt_seq),
    .inj_arm      (u_inj.arm),
    .inj_sel      (u_inj.sel_now),
    .inj_fired    (u_inj.fired),
    .inj_changed  (u_inj.lane_hit != '0),
    .trc_wr_sel   (u_trace.wr_sel),
    .trc_enable   (u_trace.enable),
    .trc_stopped  (u_trace.stopped),
    .trc_rd_go    (u_trace.rd_go)
);
