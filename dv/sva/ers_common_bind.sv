// ers_common_bind: binds the common cells' checkers into every instance of the cell, wherever
// a unit uses it.
bind ers_credit ers_chk_credit #(
    .MAX(MAX)
) u_chk_credit (
    .clk  (clk),
    .rst  (rst),
    .take (take),
    .give (give),
    .avail(avail),
    .count(count)
);
bind ers_fifo ers_chk_fifo #(
    .DEPTH(DEPTH),
    .CW   (CW)
) u_chk_fifo (
    .clk     (clk),
    .rst     (rst),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .count   (count)
);
