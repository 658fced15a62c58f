// Binds the LLC cover points into every bank.
bind rwz_bank rwz_cover_llc u_cover_llc (
    .clk(clk),
    .rst_n(rst_n),
    .decide_valid({u_sf_pipe.g_llc[1].u_decide.valid, u_sf_pipe.g_llc[0].u_decide.valid}),
    .decide_cls({u_sf_pipe.g_llc[1].u_decide.cls, u_sf_pipe.g_llc[0].u_decide.cls}),
    .decide_hit_vec({u_sf_pipe.g_llc[1].u_decide.hit_vec, u_sf_pipe.g_llc[0].u_decide.hit_vec}),
    .decide_pinned({u_sf_pipe.g_llc[1].u_decide.pinned, u_sf_pipe.g_llc[0].u_decide.pinned}),
    .decide_in_range({u_sf_pipe.g_llc[1].u_decide.in_range, u_sf_pipe.g_llc[0].u_decide.in_range}),
    .decide_dirty({u_sf_pipe.g_llc[1].u_decide.way_dirty, u_sf_pipe.g_llc[0].u_decide.way_dirty}),
    .decide_line_active({u_sf_pipe.g_llc[1].u_decide.line_active, u_sf_pipe.g_llc[0].u_decide.line_active}),
    .decide_alloc_ok({
      |(u_sf_pipe.g_llc[1].u_decide.choice_ok & u_sf_pipe.g_llc[1].u_decide.choice_select),
      |(u_sf_pipe.g_llc[0].u_decide.choice_ok & u_sf_pipe.g_llc[0].u_decide.choice_select)
    }),
    .decide_victim_dirty({
      u_sf_pipe.g_llc[1].u_decide.victim_dirty, u_sf_pipe.g_llc[0].u_decide.victim_dirty
    }),
    .decide_wb_free({u_sf_pipe.g_llc[1].u_decide.wb_free, u_sf_pipe.g_llc[0].u_decide.wb_free}),
    .decide_bi_valid({u_sf_pipe.g_llc[1].u_decide.bi_valid, u_sf_pipe.g_llc[0].u_decide.bi_valid}),
    .decide_bi_hit_vec({u_sf_pipe.g_llc[1].u_decide.bi_ways, u_sf_pipe.g_llc[0].u_decide.bi_ways}),
    .decide_maint_write({u_sf_pipe.g_llc[1].u_decide.maint_write, u_sf_pipe.g_llc[0].u_decide.maint_write}),
    .clean_only(u_sf_pipe.scope_q.clean_only),
    .alloc_dis(u_sf_pipe.reg_pipe_llc_alloc_dis),
    .traffic_valid_s3(u_sf_pipe.valid_s3[0]),
    .traffic_kind_s3(u_sf_pipe.op_s3[0].kind),
    .byp_beat_take(byp_mem_wb_valid && mem_byp_wb_ready),
    .byp_beat_last(byp_mem_wb.last),
    .byp_beat_keep(byp_mem_wb.llc_keep),
    .byp_beat_strb(byp_mem_wb.strb),
    .data_write_issue({u_llc_data.g_lane[1].u_lane.issue_write, u_llc_data.g_lane[0].u_lane.issue_write}),
    .data_write_kind({u_llc_data.g_lane[1].u_lane.head_kind, u_llc_data.g_lane[0].u_lane.head_kind}),
    .data_write_line({u_llc_data.g_lane[1].u_lane.pick.op.line, u_llc_data.g_lane[0].u_lane.pick.op.line}),
    .data_write_fill_err({
      u_llc_data.g_lane[1].u_lane.head.fill_err, u_llc_data.g_lane[0].u_lane.head.fill_err
    }),
    .data_rewrite({u_llc_data.g_lane[1].u_lane.r_ram_write, u_llc_data.g_lane[0].u_lane.r_ram_write}),
    .data_rewrite_line({
      u_llc_data.g_lane[1].u_lane.r_op_q.op.line, u_llc_data.g_lane[0].u_lane.r_op_q.op.line
    }),
    .data_scrub_pending({
      u_llc_data.g_lane[1].u_lane.r_valid_q && u_llc_data.g_lane[1].u_lane.r_ram_pending_q,
      u_llc_data.g_lane[0].u_lane.r_valid_q && u_llc_data.g_lane[0].u_lane.r_ram_pending_q
    }),
    .data_scrub_skip({u_llc_data.g_lane[1].u_lane.r_skip, u_llc_data.g_lane[0].u_lane.r_skip}),
    .data_read_first({u_llc_data.g_lane[1].u_lane.r_first_q, u_llc_data.g_lane[0].u_lane.r_first_q}),
    .data_read_kind({u_llc_data.g_lane[1].u_lane.r_op_q.op.kind, u_llc_data.g_lane[0].u_lane.r_op_q.op.kind}),
    .data_read_line({u_llc_data.g_lane[1].u_lane.r_op_q.op.line, u_llc_data.g_lane[0].u_lane.r_op_q.op.line}),
    .data_read_uncorrectable({
      u_llc_data.g_lane[1].u_lane.r_uncorrectable_q, u_llc_data.g_lane[0].u_lane.r_uncorrectable_q
    })
);
