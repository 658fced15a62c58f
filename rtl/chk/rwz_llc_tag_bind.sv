// Binds the LLC tag checker into every pipeline instance.
bind rwz_sf_pipe rwz_llc_tag_chk u_llc_tag_chk (.*);
