// Binds the checkers into every ers_era instance: the valid/ready protocol of the solver input
// and the unit's own properties (order, root buffer and queue occupancy, reader and engine
// counts, Gamma hold register, output register, result form).
bind ers_era ers_chk_vr #(
    .W((4 * T_MAX + 1) * ers_pkg::SYM_W + ers_pkg::CNT_W + 1 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_era.out")
) u_chk_era_out (
    .clk    (clk),
    .rst    (rst),
    .valid  (out.valid),
    .ready  (out.ready),
    .payload({out.tsyn, out.gamma, out.n_era, out.overflow, out.ctx})
);

bind ers_era ers_era_chk #(
    .T_MAX     (T_MAX),
    .N_PROFILES(N_PROFILES),
    .NRB       (RB_ROWS * P),
    .CLM_W     ($clog2(RB_ROWS * P + 1)),
    .AV_W      ($clog2(RB_ROWS * P + 1)),
    .RD_W      (RD_W),
    .Q_DEPTH   (Q_DEPTH),
    .QC_W      ($clog2(Q_DEPTH + 1))
) u_chk_era (
    .clk         (clk),
    .rst         (rst),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_eof      (in.eof),
    .in_ctx      (in.ctx),
    .synd_valid  (synd.valid),
    .synd_ready  (synd.ready),
    .synd_ctx    (synd.ctx),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_ctx     (out.ctx),
    .out_gamma   (out.gamma),
    .out_tsyn    (out.tsyn),
    .out_n_era   (out.n_era),
    .out_overflow(out.overflow),
    .prof_nk     (prof.nk),
    .claim       (u_cap.claim),
    .avail       (u_bld.avail),
    .rb_rd_n     (rb_rd_n),
    .mq_push     (u_cap.mq_push),
    .mq_wr_ready (u_cap.unused_wr_ready[0]),
    .mq_valid    (mq_valid),
    .mq_pop      (mq_pop),
    .mq_count    (u_cap.mq_count),
    .bq_push     (u_cap.bq_push),
    .bq_wr_ready (u_cap.unused_wr_ready[1]),
    .bq_valid    (bq_valid),
    .bq_pop      (bq_pop),
    .bq_count    (u_cap.bq_count),
    .bq_n_root   (bq_data.n_root),
    .rd_cons     (u_bld.cons),
    .gh_valid    (gh_valid),
    .gh_load     (u_bld.gh_xfer || u_bld.gh_direct),
    .gh_release  (gh_release),
    .mod_ld      (u_mod.ld),
    .mod_state   (u_mod.state),
    .mod_cnt     (u_mod.mod_cnt),
    .mod_ngrp    (u_mod.mod_ngrp),
    .mod_out     (u_mod.mod_out),
    .byp_sin     (u_mod.byp_sin),
    .byp_syn     (u_mod.byp_syn)
);
