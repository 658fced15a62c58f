// Checker of the one-port RAM wrapper, bound into every instance.
bind rwz_ram_1p rwz_ram_1p_chk #(.DEPTH(DEPTH)) u_chk (.*);
