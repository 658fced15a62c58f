// Binds the snoop-filter pipeline checker into every pipeline instance.
bind rwz_sf_pipe rwz_sf_pipe_chk #(.BANK(BANK)) u_chk (.*);
