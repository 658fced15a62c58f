// Binds the simulation form of the snoop engine proof into every snoop engine.
bind rwz_snp_eng rwz_snp_prop_chk u_prop_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .trk_snp_start_valid(trk_snp_start_valid),
    .trk_snp_start      (trk_snp_start),
    .snp_trk_done_valid (snp_trk_done_valid),
    .snp_trk_done       (snp_trk_done),
    .snp_rtr_snp_valid  (snp_rtr_snp_valid),
    .snp_rtr_snp        (snp_rtr_snp),
    .rtr_snp_snp_ready  (rtr_snp_snp_ready),
    .srsp_end           (srsp_end),
    .srsp_expected      (srsp_expected),
    .srsp_entry         (srsp_entry),
    .srsp_core          (srsp_core)
);
