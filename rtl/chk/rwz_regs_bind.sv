// Binds the register block checkers.
bind rwz_regs rwz_regs_chk #(.NUM_ERR_SOURCES(NUM_ERR_SOURCES)) u_chk (.*);
bind rwz_regs_llc rwz_regs_llc_chk u_chk (.*);
