// Binds the LLC port checker into every snoop-filter pipeline.
bind rwz_sf_pipe rwz_sf_pipe_llc_chk #(.HOLD_PORTS(HOLD_PORTS)) u_llc_chk (.*);
