// Binds the decode checker.
bind rwz_decode rwz_decode_chk u_chk (.*);
