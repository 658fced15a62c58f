// Binds the sweep walker checkers.
bind rwz_sweep rwz_sweep_chk u_chk (.*);
bind rwz_sweep_cursor rwz_sweep_cursor_chk #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_chk (.*);
