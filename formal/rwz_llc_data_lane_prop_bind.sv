// Binds the queue and order proof properties into each LLC data sub-array.
bind rwz_llc_data_lane rwz_llc_data_lane_prop #(
    .PUSH_PORTS(PUSH_PORTS)
) u_prop (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push         (push),
    .issue        (issue),
    .pick         (pick),
    .r_ram_write  (r_ram_write),
    .r_op         (r_op_q.op),
    .ram_en       (ram_en),
    .ram_addr     (ram_addr),
    .pool_reserved(8'(pool_reserved_q)),
    .pool_used    (8'(pool_used_q)),
    .queue_count  (8'(queue_count)),
    .ring_count   (8'(u_queue.ring_count_q)),
    .rd_ptr       (8'(u_queue.rd_ptr_q)),
    .wr_ptr       (8'(u_queue.wr_ptr_q)),
    .head_valid   (u_queue.head_valid_q),
    .head         (u_queue.head_q),
    .ring         (u_queue.data_q),
    .pool_ready   (pool_ready_q),
    .x_valid      (x_valid_q),
    .x_op         (x_op_q.op),
    .d_valid      (d_valid_q),
    .d_op         (d_op_q.op),
    .r_valid      (r_valid_q),
    .r_ram_pending(r_ram_pending_q)
);
