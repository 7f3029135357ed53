// ers_cbuf_arb_bind: binds ers_cbuf_arb_chk into every channel of the errata and decision merge.
bind ers_cbuf_arb_ch ers_cbuf_arb_chk #(
    .W(W)
) u_arb_chk (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .hold_v   (hold_v),
    .cand     (cand),
    .win      (win),
    .out_free (out_free)
);
