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
