// Binds the sweep walker checker.
bind rwz_sweep rwz_sweep_chk u_chk (.*);
