// Binds the tracker proof properties into the tracker.
bind rwz_trk rwz_trk_prop u_prop (
    .clk              (clk),
    .rst_n            (rst_n),
    .waiting_entries  (waiting_entries),
    .parked_entries   (parked_entries),
    .request_active   (request_active),
    .byp_q            (byp_q),
    .alloc_onehot     (alloc_onehot),
    .activate_onehot  (activate_onehot),
    .free_onehot      (free_onehot),
    .entry_line       (entry_line),
    .trk_rtr_rsp_valid(trk_rtr_rsp_valid),
    .trk_rtr_rsp      (trk_rtr_rsp),
    .rtr_trk_rsp_ready(rtr_trk_rsp_ready)
);
