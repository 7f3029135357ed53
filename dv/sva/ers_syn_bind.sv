// Binds the checkers into every ers_syn instance: the valid/ready protocol of the syndrome
// output and the unit's own properties (framing and beat count, stage 1 hold, result register
// occupancy, output order).
bind ers_syn ers_chk_vr #(
    .W(2 * T_MAX * ers_pkg::SYM_W + $bits(ers_pkg::cw_ctx_t)),
    .NAME("ers_syn.out")
) u_chk_syn_out (
    .clk    (clk),
    .rst    (rst),
    .valid  (out.valid),
    .ready  (out.ready),
    .payload({out.synd, out.ctx})
);

bind ers_syn ers_syn_chk #(
    .T_MAX     (T_MAX),
    .N_PROFILES(N_PROFILES)
) u_chk_syn (
    .clk       (clk),
    .rst       (rst),
    .in_valid  (in.valid),
    .in_ready  (in.ready),
    .in_sof    (in.sof),
    .in_eof    (in.eof),
    .in_ctx    (in.ctx),
    .s1_hold   (s1_hold),
    .res_load  (res_load),
    .res_valid (res_valid),
    .out_valid (out.valid),
    .out_ready (out.ready),
    .out_synd  (out.synd),
    .out_ctx   (out.ctx),
    .prof_nk   (prof.nk),
    .prof_beats(prof.beats)
);
