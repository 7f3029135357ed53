// Binds the valid/ready protocol checker into every instance of each valid/ready interface,
// so that every unit boundary is checked in every testbench that uses the interface.

bind ers_sym_if ers_chk_vr #(
    .W($bits({sym, era, lane_vld, sof, eof, ctx})),
    .NAME("ers_sym_if")
) u_chk_sym_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({sym, era, lane_vld, sof, eof, ctx})
);

bind ers_synd_if ers_chk_vr #(
    .W($bits({synd, ctx})),
    .NAME("ers_synd_if")
) u_chk_synd_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({synd, ctx})
);

bind ers_kes_if ers_chk_vr #(
    .W($bits({tsyn, gamma, n_era, overflow, skip, ctx})),
    .NAME("ers_kes_if")
) u_chk_kes_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({tsyn, gamma, n_era, overflow, skip, ctx})
);

bind ers_loc_if ers_chk_vr #(
    .W($bits({sigma, gamma, omega, sig_deg, n_era, fail, overflow, skip, ctx})),
    .NAME("ers_loc_if")
) u_chk_loc_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({sigma, gamma, omega, sig_deg, n_era, fail, overflow, skip, ctx})
);

bind ers_errata_if ers_chk_vr #(
    .W($bits({row, val, last, ctx})),
    .NAME("ers_errata_if")
) u_chk_errata_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({row, val, last, ctx})
);

bind ers_dec_if ers_chk_vr #(
    .W($bits({ok, reason, n_err, n_era, ctx})),
    .NAME("ers_dec_if")
) u_chk_dec_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({ok, reason, n_err, n_era, ctx})
);

bind ers_rec_if ers_chk_vr #(
    .W($bits({rec, ctx})),
    .NAME("ers_rec_if")
) u_chk_rec_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({rec, ctx})
);

bind ers_job_if ers_chk_vr #(
    .W($bits({job})),
    .NAME("ers_job_if")
) u_chk_job_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({job})
);

bind ers_plist_if ers_chk_vr #(
    .W($bits({slot, prof, pos, en, last})),
    .NAME("ers_plist_if")
) u_chk_plist_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({slot, prof, pos, en, last})
);

bind ers_rdcmd_if ers_chk_vr #(
    .W($bits({stream, slot, addr, len})),
    .NAME("ers_rdcmd_if")
) u_chk_rdcmd_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({stream, slot, addr, len})
);

bind ers_rddata_if ers_chk_vr #(
    .W($bits({data, resp, first, last, slot})),
    .NAME("ers_rddata_if")
) u_chk_rddata_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({data, resp, first, last, slot})
);

bind ers_wrcmd_if ers_chk_vr #(
    .W($bits({slot, addr, len})),
    .NAME("ers_wrcmd_if")
) u_chk_wrcmd_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({slot, addr, len})
);

bind ers_wrdata_if ers_chk_vr #(
    .W($bits({data, nbytes, last})),
    .NAME("ers_wrdata_if")
) u_chk_wrdata_vr (
    .clk    (clk),
    .rst    (rst),
    .valid  (valid),
    .ready  (ready),
    .payload({data, nbytes, last})
);

bind ers_regbus_if ers_chk_regbus u_chk_regbus (
    .clk (clk),
    .rst (rst),
    .req (req),
    .ack (ack),
    .addr(addr),
    .we  (we)
);
