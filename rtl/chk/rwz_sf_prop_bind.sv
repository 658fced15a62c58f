// Binds the simulation form of the S3 ownership proof into every pipeline, on its traffic lane.
bind rwz_sf_pipe rwz_sf_prop_chk u_prop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry           (merged_s3[0].entry),
    .way_write       (way_write_s3[0]),
    .way_entry       (way_entry_s3[0]),
    .policy_err_valid(policy_err_valid_s3),
    .policy_err_cls  (policy_err_cls_s3)
);
