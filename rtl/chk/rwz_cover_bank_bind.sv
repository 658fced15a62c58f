// Binds the bank cover points.
bind rwz_bank rwz_cover_bank u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(u_sf_pipe.valid_s3[0]),
    .lookup_park(u_sf_pipe.park_s3[0]),
    .lookup_park_for_bi(u_sf_pipe.park_for_bi_s3),
    .lookup_kind(u_sf_pipe.op_s3[0].kind),
    .lookup_opcode(u_sf_pipe.u_lookup.opcode),
    .lookup_hit(u_sf_pipe.u_lookup.hit),
    .lookup_owned(u_sf_pipe.u_lookup.hit_entry.owned),
    .lookup_targets(u_sf_pipe.u_lookup.targets),
    .lookup_requester_holds(u_sf_pipe.u_lookup.requester_holds),
    .lookup_need_victim(u_sf_pipe.need_victim_s3),
    .lookup_sharers(u_sf_pipe.merged_s3[0].sharers),
    .update_valid({u_sf_pipe.pipe_trk_update2_valid_s4, u_sf_pipe.pipe_trk_update_valid_s4}),
    .update({u_sf_pipe.pipe_trk_update2_s4, u_sf_pipe.pipe_trk_update_s4}),
    .op_kind_s4({u_sf_pipe.op_s4[1].kind, u_sf_pipe.op_s4[0].kind}),
    .rel_opcode_s4({u_sf_pipe.op_s4[1].rel_opcode, u_sf_pipe.op_s4[0].rel_opcode}),
    .second_err_valid(u_sf_pipe.pipe_err_valid[3:2]),
    .second_err_cls({u_sf_pipe.pipe_err[3].cls, u_sf_pipe.pipe_err[2].cls}),
    .free_entries(u_trk.free_entries),
    .bi_active(u_trk.bi_active),
    .snp_start_valid(u_snp_eng.trk_snp_start_valid),
    .snp_start_entry(u_snp_eng.trk_snp_start.entry),
    .snp_start_bi(u_snp_eng.trk_snp_start.is_bi),
    .srsp_take(u_snp_eng.srsp_take),
    .srsp_expected(u_snp_eng.srsp_expected),
    .srsp_kind(u_snp_eng.srsp_kind),
    .srsp_entry(u_snp_eng.srsp_entry),
    .srsp_core(u_snp_eng.srsp_core),
    .relseen(u_snp_eng.relseen_q),
    .srsp_end(u_snp_eng.srsp_end),
    .srsp_owner(u_snp_eng.srsp_owner),
    .srsp_dirty(u_snp_eng.ing_snp_srsp.srsp.dirty),
    .relseen_valid(u_trk.trk_snp_relseen_valid),
    .relseen_entries(u_trk.trk_snp_relseen_entries),
    .relseen_core(u_trk.trk_snp_relseen_core),
    .s2_read({
      u_sf_pipe.g_lane[1].u_lane.valid_s2_q && u_sf_pipe.g_lane[1].u_lane.read_s2,
      u_sf_pipe.g_lane[0].u_lane.valid_s2_q && u_sf_pipe.g_lane[0].u_lane.read_s2
    }),
    .s2_from_s4({
      u_sf_pipe.g_lane[1].u_lane.fwd_s4[u_sf_pipe.g_lane[1].u_lane.sub_s2].valid &&
          (u_sf_pipe.g_lane[1].u_lane.fwd_s4[u_sf_pipe.g_lane[1].u_lane.sub_s2].set ==
           u_sf_pipe.g_lane[1].u_lane.set_s2),
      u_sf_pipe.g_lane[0].u_lane.fwd_s4[u_sf_pipe.g_lane[0].u_lane.sub_s2].valid &&
          (u_sf_pipe.g_lane[0].u_lane.fwd_s4[u_sf_pipe.g_lane[0].u_lane.sub_s2].set ==
           u_sf_pipe.g_lane[0].u_lane.set_s2)
    }),
    .s2_from_s5({
      u_sf_pipe.g_lane[1].u_lane.fwd_s5[u_sf_pipe.g_lane[1].u_lane.sub_s2].valid &&
          (u_sf_pipe.g_lane[1].u_lane.fwd_s5[u_sf_pipe.g_lane[1].u_lane.sub_s2].set ==
           u_sf_pipe.g_lane[1].u_lane.set_s2),
      u_sf_pipe.g_lane[0].u_lane.fwd_s5[u_sf_pipe.g_lane[0].u_lane.sub_s2].valid &&
          (u_sf_pipe.g_lane[0].u_lane.fwd_s5[u_sf_pipe.g_lane[0].u_lane.sub_s2].set ==
           u_sf_pipe.g_lane[0].u_lane.set_s2)
    }),
    .s2_merge_next({
      u_sf_pipe.g_lane[1].u_lane.merge_next_s2, u_sf_pipe.g_lane[0].u_lane.merge_next_s2
    }),
    .search_freed(
      (u_trk.u_cam.u_search.valid_s2_q &&
       ((u_trk.u_cam.u_search.freed_entries & u_trk.u_cam.u_search.match_s2_q) != '0)) ||
      (u_trk.u_cam.u_search.valid_s3_q &&
       ((u_trk.u_cam.u_search.freed_entries & u_trk.u_cam.u_search.match_s3_q) != '0)) ||
      (u_trk.u_cam.u_search2.valid_s2_q &&
       ((u_trk.u_cam.u_search2.freed_entries & u_trk.u_cam.u_search2.match_s2_q) != '0)) ||
      (u_trk.u_cam.u_search2.valid_s3_q &&
       ((u_trk.u_cam.u_search2.freed_entries & u_trk.u_cam.u_search2.match_s3_q) != '0))
    ),
    .bi_for_older(u_trk.bi_available && ((u_trk.bi_wait_d & u_trk.older_s3) != '0)),
    .bi_blocked_birth(
      (u_trk.birth_valid && ((u_trk.birth_match[0] & u_trk.request_active) != '0)) ||
      (u_trk.sweep_birth && ((u_trk.birth_match[1] & u_trk.request_active) != '0))
    ),
    .mem_s3_read(u_mem_master.pipe_mem_rd_valid_s3),
    .mem_trk_read(u_mem_master.trk_mem_rd_valid),
    .mem_read_after_write(u_mem_master.u_rd_queue.enqueue && u_mem_master.u_rd_queue.arrived_dep),
    .pass_wait(u_sf_pipe.u_stage_a.pass_wait_q),
    .pass_waiting(
      u_sf_pipe.u_stage_a.init_done &&
      (|(u_sf_pipe.u_stage_a.swp_pipe_pass_valid &
         (u_sf_pipe.u_stage_a.llc_pass ? u_sf_pipe.u_stage_a.llc_pipe_pool_ready : '1))) &&
      !u_sf_pipe.u_stage_a.pass_take
    ),
    .sweep_bi_empty_pick(u_trk.u_sweep_bi.pick_valid && u_trk.u_sweep_bi.pick_empty)
);
