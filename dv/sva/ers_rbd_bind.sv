// Binds the checkers into every ers_rbd instance: the valid/ready protocol of the position
// list input and of the three outputs (solver bank, errata rows, decisions), and the unit's
// own properties (order, verdicts, skip tokens, rows, decisions, job fail, constants, value
// array).
bind ers_rbd ers_chk_vr #(
    .W(ers_pkg::JOB_W + ers_pkg::PROF_W + NL * (ers_pkg::LIST_W + 1) + 1),
    .NAME("ers_rbd.plist")
) u_chk_rbd_plist (
    .clk    (clk),
    .rst    (rst),
    .valid  (plist.valid),
    .ready  (plist.ready),
    .payload({plist.slot, plist.prof, plist.pos, plist.en, plist.last})
);

bind ers_rbd ers_chk_vr #(
    .W((4 * T_MAX + 1) * ers_pkg::SYM_W + ers_pkg::CNT_W + 2 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_rbd.kes")
) u_chk_rbd_kes (
    .clk    (clk),
    .rst    (rst),
    .valid  (kes.valid),
    .ready  (kes.ready),
    .payload({kes.tsyn, kes.gamma, kes.n_era, kes.overflow, kes.skip, kes.ctx})
);

bind ers_rbd ers_chk_vr #(
    .W(ers_pkg::BEAT_W + P * ers_pkg::SYM_W + 1 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_rbd.errata")
) u_chk_rbd_errata (
    .clk    (clk),
    .rst    (rst),
    .valid  (errata.valid),
    .ready  (errata.ready),
    .payload({errata.row, errata.val, errata.last, errata.ctx})
);

bind ers_rbd ers_chk_vr #(
    .W(1 + $bits(ers_pkg::unc_reason_e) + 2 * ers_pkg::CNT_W + 2 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_rbd.dec")
) u_chk_rbd_dec (
    .clk    (clk),
    .rst    (rst),
    .valid  (dec.valid),
    .ready  (dec.ready),
    .payload({dec.ok, dec.reason, dec.n_err, dec.n_era, dec.rbd, dec.unchecked, dec.ctx})
);

bind ers_rbd ers_rbd_chk #(
    .T_MAX     (T_MAX),
    .N_PROFILES(N_PROFILES)
) u_chk_rbd (
    .clk           (clk),
    .rst           (rst),
    .in_valid      (c_valid),
    .in_ready      (c_go || !c_valid),
    .in_ctx        (c_ctx),
    .in_tsyn       (c_tsyn),
    .in_n_era      (c_n_era),
    .in_overflow   (c_overflow),
    .kes_valid     (kes.valid),
    .kes_ready     (kes.ready),
    .kes_ctx       (kes.ctx),
    .kes_tsyn      (kes.tsyn),
    .kes_n_era     (kes.n_era),
    .kes_skip      (kes.skip),
    .errata_valid  (errata.valid),
    .errata_ready  (errata.ready),
    .errata_row    (errata.row),
    .errata_last   (errata.last),
    .errata_ctx    (errata.ctx),
    .dec_valid     (dec.valid),
    .dec_ready     (dec.ready),
    .dec_ok        (dec.ok),
    .dec_reason    (dec.reason),
    .dec_n_err     (dec.n_err),
    .dec_n_era     (dec.n_era),
    .dec_rbd       (dec.rbd),
    .dec_ctx       (dec.ctx),
    .jobfail_valid (jobfail.valid),
    .jobfail_slot  (jobfail.slot),
    .jobfail_status(jobfail.status),
    .plist_valid   (plist.valid),
    .plist_ready   (plist.ready),
    .plist_last    (plist.last),
    .plist_slot    (plist.slot),
    .prof_beats    (prof.beats),
    .syn_ready     (syn.ready),
    .s_ld          (s_ld),
    .s_ctx         (s_ctx),
    .rebuilt       (vq_push && vq_push_rb),
    .rebuilt_ctx   (nochk ? s_ctx : fin_ctx),
    .verdict       (vq_push),
    .verdict_ctx   (nochk ? s_ctx : fin_ctx),
    .vq_pop        (vq_pop),
    .vq_rebuilt    (vq_h_rebuilt),
    .cst_ready     (cst_ready),
    .cst_slot      (cst_slot),
    .mac_ld        (s_ld),
    .mac_load_ok   (mac_ok && space == '0),
    .fin_v         (fin_v),
    .fin_take      (fin_take),
    .rows_free     (rows_free || !fin_rebuilt)
);
