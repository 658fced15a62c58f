// Binds the LLC decision checker into every lane's decision.
bind rwz_llc_decide rwz_llc_decide_chk u_chk (.*);
