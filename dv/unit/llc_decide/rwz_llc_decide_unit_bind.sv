// Binds the LLC decision checker to the decision alone, which has no reset, armed from time zero.
bind rwz_llc_decide rwz_llc_decide_chk #(
    .ARMED(1'b1)
) u_chk (
    .clk  (1'b0),
    .rst_n(1'b1),
    .*
);
