// Binds the ingress checker.
bind rwz_ingress rwz_ingress_chk u_chk (.*);
