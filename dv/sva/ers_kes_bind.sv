// Binds the checkers of the key-equation solver: valid/ready protocol of every solver's input
// and result port and of the bank's (result payload: sigma, gamma, omega, sig_deg, n_era,
// fail, overflow, skip, ctx), the solver control properties, the bank's two rotation pointers
// (always exactly one-hot: the request vector is all ones), and the bank's registered
// in.ready against the dispatch solver's own in.ready register (a one-bit grant that must
// follow its request both ways, that is, equal it). The solver's s_nz are the nonzero flags
// of its sigma cells (T_MAX+1) and out_len its final BM length L of the errors' part.
bind ers_kes ers_chk_vr #(
    .W((4 * T_MAX + 1) * ers_pkg::SYM_W + ers_pkg::CNT_W + 2 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_kes.in")
) u_chk_kes_in (
    .clk    (clk),
    .rst    (rst),
    .valid  (in.valid),
    .ready  (in.ready),
    .payload({in.tsyn, in.gamma, in.n_era, in.overflow, in.skip, in.ctx})
);

bind ers_kes ers_chk_vr #(
    .W((5 * T_MAX + 2) * ers_pkg::SYM_W + 2 * ers_pkg::CNT_W + 3 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_kes.out")
) u_chk_kes_out (
    .clk(clk),
    .rst(rst),
    .valid(out.valid),
    .ready(out.ready),
    .payload({
      out.sigma,
      out.gamma,
      out.omega,
      out.sig_deg,
      out.n_era,
      out.fail,
      out.overflow,
      out.skip,
      out.ctx
    })
);

bind ers_kes ers_kes_chk #(
    .CW(ers_pkg::CNT_W),
    .NS(T_MAX + 1)
) u_chk_kes (
    .clk      (clk),
    .rst      (rst),
    .in_ready (in.ready),
    .fire_in  (fire_in),
    .in_skip  (in.skip),
    .idle     (st == ST_IDLE),
    .bm_iter  (bm_iter),
    .left     (left_q),
    .r_idx    (r_q),
    .bm_len   (bm_len_q),
    .res_offer(res_offer),
    .out_ready(out.ready),
    .sig_flags(s_nz),
    .hazard   (out_hazard),
    .sig_len  (out_len)
);

bind ers_kes_bank ers_chk_vr #(
    .W((4 * T_MAX + 1) * ers_pkg::SYM_W + ers_pkg::CNT_W + 2 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_kes_bank.in")
) u_chk_bank_in (
    .clk    (clk),
    .rst    (rst),
    .valid  (in.valid),
    .ready  (in.ready),
    .payload({in.tsyn, in.gamma, in.n_era, in.overflow, in.skip, in.ctx})
);

bind ers_kes_bank ers_chk_vr #(
    .W((5 * T_MAX + 2) * ers_pkg::SYM_W + 2 * ers_pkg::CNT_W + 3 + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_kes_bank.out")
) u_chk_bank_out (
    .clk(clk),
    .rst(rst),
    .valid(out.valid),
    .ready(out.ready),
    .payload({
      out.sigma,
      out.gamma,
      out.omega,
      out.sig_deg,
      out.n_era,
      out.fail,
      out.overflow,
      out.skip,
      out.ctx
    })
);

bind ers_kes_bank ers_chk_onehot #(
    .N(N_SOLVERS),
    .NAME("ers_kes_bank.disp_sel")
) u_chk_bank_disp (
    .clk  (clk),
    .rst  (rst),
    .req  ({N_SOLVERS{1'b1}}),
    .grant(disp_sel)
);

bind ers_kes_bank ers_chk_onehot #(
    .N(N_SOLVERS),
    .NAME("ers_kes_bank.coll_sel")
) u_chk_bank_coll (
    .clk  (clk),
    .rst  (rst),
    .req  ({N_SOLVERS{1'b1}}),
    .grant(coll_sel)
);

bind ers_kes_bank ers_chk_onehot #(
    .N   (1),
    .NAME("ers_kes_bank.in_ready")
) u_chk_bank_ready (
    .clk  (clk),
    .rst  (rst),
    .req  (|(disp_sel & sin_ready)),
    .grant(in_ready_q)
);
