// Binds the sweep walker checkers.
bind rwz_sweep rwz_sweep_chk u_chk (.*);
bind rwz_sweep rwz_sweep_lag_chk #(.LAG_LIMIT(LAG_LIMIT)) u_lag_chk (.*);
bind rwz_sweep_cursor rwz_sweep_cursor_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .LAG_LIMIT  (LAG_LIMIT)
) u_chk (.*);
