// Checker of the bypass unit, bound into its instance.
bind rwz_byp rwz_byp_chk u_chk (
    .*,
    .wr_idle((u_wr.ring_valid_q == '0) && (u_wr.slot_valid_q == '0) && !u_wr.bvalid_q && !u_wr.rd_valid_q
             && (u_wr.out_count == '0) && (u_wr.issue_count == '0)),
    .rd_idle((u_rd.ring_valid_q == '0) && (u_rd.slot_valid_q == '0) && !u_rd.rd_valid_q && (u_rd.out_count == '0)
             && (u_rd.issue_count == '0) && (u_rd.order_count == '0))
);
