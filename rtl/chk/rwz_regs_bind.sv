// Binds the register block checker.
bind rwz_regs rwz_regs_chk #(.NUM_ERR_SOURCES(NUM_ERR_SOURCES)) u_chk (.*);
