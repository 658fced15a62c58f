// Checker of the memory master, bound into every instance.
bind rwz_mem_master rwz_mem_master_chk u_chk (
    .*,
    .rd_idle((u_rd_queue.busy_q == '0) && !u_rd_queue.ar_valid_q && !u_rd_queue.arr_valid_q),
    .r_idle(!u_line_buf.r_pop_valid && !u_line_buf.done_valid_q && !u_line_buf.byp_r_valid_q
            && (u_line_buf.hit_q == '0) && !u_line_buf.hit_arrive_q),
    .wb_idle((u_wb_buf.slot_valid_q == '0) && !u_wb_buf.stage_valid_q && !u_wb_buf.err_valid_q
             && !u_wb_buf.byp_done_valid_q && !u_wb_buf.byp_b_valid_q && (u_wb_buf.u_order.join_valid_q == '0)
             && (u_wb_buf.kept_valid_q == '0)),
    .wb_next_ready(!u_wb_buf.next_valid_q || u_wb_buf.issue_ready[u_wb_buf.next_slot_q])
);
