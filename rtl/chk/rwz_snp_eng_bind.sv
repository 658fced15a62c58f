// Attaches the snoop engine checker to every snoop engine.
bind rwz_snp_eng rwz_snp_eng_chk #(.BANK(BANK)) u_chk (.*);
