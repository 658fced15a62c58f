// Binds the LLC decision checker to the decision of each lane in every pipeline.
// The decision has no clock, so the checker takes the pipeline's clock and reset.
bind rwz_sf_pipe rwz_llc_decide_chk u_llc_decide_chk0 (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (g_llc[0].u_decide.valid),
    .cls          (g_llc[0].u_decide.cls),
    .op_line      (g_llc[0].u_decide.op_line),
    .hit_vec      (g_llc[0].u_decide.hit_vec),
    .bi_valid     (g_llc[0].u_decide.bi_valid),
    .bi_tag       (g_llc[0].u_decide.bi_tag),
    .bi_ways      (g_llc[0].u_decide.bi_ways),
    .entry        (g_llc[0].u_decide.entry),
    .pinned       (g_llc[0].u_decide.pinned),
    .way_write    (g_llc[0].u_decide.way_write),
    .way_entry    (g_llc[0].u_decide.way_entry),
    .update       (g_llc[0].u_decide.update),
    .wb_take_valid(g_llc[0].u_decide.wb_take_valid),
    .hold_valid   (g_llc[0].u_decide.hold_valid),
    .hold         (g_llc[0].u_decide.hold),
    .push_valid   (g_llc[0].u_decide.push_valid),
    .push         (g_llc[0].u_decide.push)
);
bind rwz_sf_pipe rwz_llc_decide_chk u_llc_decide_chk1 (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (g_llc[1].u_decide.valid),
    .cls          (g_llc[1].u_decide.cls),
    .op_line      (g_llc[1].u_decide.op_line),
    .hit_vec      (g_llc[1].u_decide.hit_vec),
    .bi_valid     (g_llc[1].u_decide.bi_valid),
    .bi_tag       (g_llc[1].u_decide.bi_tag),
    .bi_ways      (g_llc[1].u_decide.bi_ways),
    .entry        (g_llc[1].u_decide.entry),
    .pinned       (g_llc[1].u_decide.pinned),
    .way_write    (g_llc[1].u_decide.way_write),
    .way_entry    (g_llc[1].u_decide.way_entry),
    .update       (g_llc[1].u_decide.update),
    .wb_take_valid(g_llc[1].u_decide.wb_take_valid),
    .hold_valid   (g_llc[1].u_decide.hold_valid),
    .hold         (g_llc[1].u_decide.hold),
    .push_valid   (g_llc[1].u_decide.push_valid),
    .push         (g_llc[1].u_decide.push)
);
