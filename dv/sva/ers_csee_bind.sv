// ers_csee_bind: binds ers_csee_chk into every ers_csee instance.
bind ers_csee ers_csee_chk #(
    .P    (P),
    .T_MAX(T_MAX)
) u_csee_chk (
    .clk         (clk),
    .rst         (rst),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_coef     ({in.sigma, in.gamma, in.omega}),
    .in_flags    ({in.sig_deg, in.n_era, in.fail, in.overflow}),
    .in_ctx      (in.ctx),
    .e_valid     (errata.valid),
    .e_ready     (errata.ready),
    .e_row       (errata.row),
    .e_val       (errata.val),
    .e_last      (errata.last),
    .e_ctx       (errata.ctx),
    .d_valid     (dec.valid),
    .d_ready     (dec.ready),
    .d_ok        (dec.ok),
    .d_reason    (dec.reason),
    .d_n_err     (dec.n_err),
    .d_n_era     (dec.n_era),
    .d_ctx       (dec.ctx),
    .s2_valid    (s2_valid),
    .err_wr_ready(err_wr_ready),
    .dec_wr      (dec_wr),
    .dec_wr_ready(dec_wr_ready),
    .sh_valid    (sh_valid),
    .load        (load),
    .start       (start)
);
