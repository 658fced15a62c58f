// Binds the entry place proof properties into the LLC data unit.
bind rwz_llc_data rwz_llc_data_prop #(
    .HOLD_PORTS(HOLD_PORTS),
    .PUSH_PORTS(PUSH_PORTS)
) u_prop (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_llc_hold_valid_s3(pipe_llc_hold_valid_s3),
    .pipe_llc_hold_s3      (pipe_llc_hold_s3),
    .push_valid            (push_valid),
    .push                  (push)
);
