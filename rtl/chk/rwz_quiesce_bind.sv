// Binds the quiesce checker into the top level.
bind rwz_top rwz_quiesce_chk u_quiesce_chk (
    .clk  (clk),
    .rst_n(rst_sync_n)
);
