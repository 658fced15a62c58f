// Checker of the memory master, bound into every instance.
bind rwz_mem_master rwz_mem_master_chk u_chk (.*);
