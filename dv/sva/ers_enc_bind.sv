// Binds the valid/ready protocol checkers into every ers_enc instance: message input and
// codeword output, and the coefficient engine's start/done exclusion.
bind ers_enc ers_chk_vr #(
    .W($bits({in.sym, in.lane_vld, in.sof, in.eof, in.ctx})),
    .NAME("ers_enc.in")
) u_chk_enc_in (
    .clk    (clk),
    .rst    (rst),
    .valid  (in.valid),
    .ready  (in.ready),
    .payload({in.sym, in.lane_vld, in.sof, in.eof, in.ctx})
);

bind ers_enc ers_chk_vr #(
    .W($bits({out.sym, out.lane_vld, out.sof, out.eof, out.ctx})),
    .NAME("ers_enc.out")
) u_chk_enc_out (
    .clk    (clk),
    .rst    (rst),
    .valid  (out.valid),
    .ready  (out.ready),
    .payload({out.sym, out.lane_vld, out.sof, out.eof, out.ctx})
);

bind ers_enc ers_enc_chk u_chk_enc (
    .clk       (clk),
    .rst       (rst),
    .coef_start(coef_start),
    .coef_busy (coef_busy),
    .in_fire   (in_fire),
    .in_emit   (in_emit),
    .par_fire  (par_fire)
);
