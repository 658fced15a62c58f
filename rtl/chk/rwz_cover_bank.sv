// Cover points of one bank.
module rwz_cover_bank
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PIPELINE S3, TRAFFIC LANE
    input logic lookup_valid,
    input logic lookup_park,
    input logic lookup_park_for_bi,
    input op_kind_e lookup_kind,
    input req_opcode_e lookup_opcode,  // reserved already mapped
    input logic lookup_hit,
    input logic lookup_owned,
    input core_vec_t lookup_targets,
    input logic lookup_requester_holds,
    input logic lookup_need_victim,
    input logic [NUM_WAYS-1:0][SHARER_CNT_W-1:0] lookup_sharers,

    // PIPELINE S4, BOTH LANES
    input logic        [1:0] update_valid,
    input trk_update_t [1:0] update,
    input op_kind_e    [1:0] op_kind_s4,
    input rel_opcode_e [1:0] rel_opcode_s4,
    input logic        [1:0] second_err_valid,
    input err_class_e  [1:0] second_err_cls,

    // TRACKER
    input logic [    TRK_GENERAL-1:0] free_entries,
    input logic [TRK_BI_RESERVED-1:0] bi_active,

    // SNOOP ENGINE
    input logic                         snp_start_valid,
    input trk_idx_t                     snp_start_entry,
    input logic                         snp_start_bi,
    input logic                         srsp_take,
    input logic                         srsp_expected,
    input srsp_kind_e                   srsp_kind,
    input trk_idx_t                     srsp_entry,
    input core_idx_t                    srsp_core,
    input core_vec_t  [TRK_ENTRIES-1:0] relseen,
    input logic                         srsp_end,
    input logic                         srsp_owner,       // from the entry's snooped owner
    input logic                         srsp_dirty,

    // TRACKER RELEASE NOTES, per lane
    input logic      [1:0] relseen_valid,
    input trk_vec_t  [1:0] relseen_entries,
    input core_idx_t [1:0] relseen_core,

    // S2 READS, per lane
    input logic [1:0] s2_read,
    input logic [1:0] s2_from_s4,    // set written in S4
    input logic [1:0] s2_from_s5,    // set written last cycle
    input logic [1:0] s2_merge_next, // op ahead merged in S3

    // TRACKER HAZARDS
    input logic search_freed,  // searched holder freed in flight
    input logic bi_for_older,  // BI entry kept for waiter
    input logic bi_blocked_birth,  // BI born behind request

    // MEMORY MASTER READS
    input logic mem_s3_read,
    input logic mem_trk_read,
    input logic mem_read_after_write, // queued read waits for B

    // SWEEP PASS WAIT
    input logic [2:0] pass_wait,
    input logic       pass_waiting, // pass that may be offered, none taken

    // UNREACHABLE ARMS
    input logic sweep_bi_empty_pick
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // a set counts as nearly full in the tracker with this many general entries left
  localparam int unsigned NEARLY_FULL_FREE = 4;
  localparam logic [2:0] PASS_WAIT_MAX = 3'd6;  // stage A's forced-pass limit

  /* verilator lint_off SYNCASYNCNET */

  // OUTCOME TABLE ROWS
  logic request;
  logic owned_by_other;
  logic owner_skipped;
  logic read_shared;
  logic read_unique;
  logic clean_unique;

  assign request        = lookup_valid && !lookup_park && (lookup_kind == OP_REQ);
  assign owned_by_other = lookup_hit && lookup_owned && (lookup_targets != '0);
  assign owner_skipped  = lookup_hit && lookup_owned && (lookup_targets == '0);
  assign read_shared    = request && (lookup_opcode == REQ_READ_SHARED);
  assign read_unique    = request && (lookup_opcode == REQ_READ_UNIQUE);
  assign clean_unique   = request && (lookup_opcode == REQ_CLEAN_UNIQUE);

  cover_row_rs_miss :
  cover property (@(posedge clk) disable iff (!checks_on) read_shared && !lookup_hit);
  cover_row_rs_hit_not_owned :
  cover property (@(posedge clk) disable iff (!checks_on) read_shared && lookup_hit && !lookup_owned);
  cover_row_rs_owned :
  cover property (@(posedge clk) disable iff (!checks_on) read_shared && owned_by_other);
  cover_row_rs_owner_skipped :
  cover property (@(posedge clk) disable iff (!checks_on) read_shared && owner_skipped);
  cover_row_ru_miss :
  cover property (@(posedge clk) disable iff (!checks_on) read_unique && !lookup_hit);
  cover_row_ru_hit_not_owned :
  cover property (@(posedge clk) disable iff (!checks_on) read_unique && lookup_hit && !lookup_owned);
  cover_row_ru_owned :
  cover property (@(posedge clk) disable iff (!checks_on) read_unique && owned_by_other);
  cover_row_ru_owner_skipped :
  cover property (@(posedge clk) disable iff (!checks_on) read_unique && owner_skipped);
  cover_row_cu_held :
  cover property (@(posedge clk) disable iff (!checks_on) clean_unique && lookup_hit && lookup_requester_holds);
  cover_row_cu_not_held :
  cover property (@(posedge clk) disable iff (!checks_on)
      clean_unique && !(lookup_hit && lookup_requester_holds));

  // RELEASES THAT FOUND THEIR LINE
  logic [1:0] release_write_back;
  logic [1:0] release_evict;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      release_write_back[lane] = update_valid[lane] && (op_kind_s4[lane] == OP_REL) &&
          update[lane].rel_hit && (rel_opcode_s4[lane] == REL_WRITE_BACK);
      release_evict[lane] = update_valid[lane] && (op_kind_s4[lane] == OP_REL) &&
          update[lane].rel_hit && (rel_opcode_s4[lane] == REL_EVICT);
    end
  end

  cover_row_write_back :
  cover property (@(posedge clk) disable iff (!checks_on) release_write_back != '0);
  cover_row_evict :
  cover property (@(posedge clk) disable iff (!checks_on) release_evict != '0);

  // FULL SET AND BI PRESSURE
  logic all_ways_shared;

  always_comb begin
    all_ways_shared = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (lookup_sharers[way] == '0) begin
        all_ways_shared = 1'b0;
      end
    end
  end

  cover_corner_full_set_tracker_nearly_full :
  cover property (@(posedge clk) disable iff (!checks_on)
      lookup_valid && (lookup_kind == OP_REQ) && lookup_need_victim && all_ways_shared &&
      ($countones(
      free_entries
  ) <= NEARLY_FULL_FREE));
  cover_bi_entries_exhausted :
  cover property (@(posedge clk) disable iff (!checks_on) bi_active == '1);
  cover_park_for_bi :
  cover property (@(posedge clk) disable iff (!checks_on) lookup_valid && lookup_park_for_bi);

  // RELEASE CROSSING A SNOOP
  // The tracker does not tell the snoop engine's answers whether their entry is a BI, so the start
  // is kept here per entry. The opcode of the release that set a release-seen bit is kept beside it.
  logic      [TRK_ENTRIES-1:0] entry_bi_q;
  core_vec_t [TRK_ENTRIES-1:0] seen_write_back_q;
  core_vec_t [TRK_ENTRIES-1:0] pending_unseen_q;
  core_vec_t [TRK_ENTRIES-1:0] pending_unseen_next;
  core_vec_t [TRK_ENTRIES-1:0] seen_now;
  core_vec_t [TRK_ENTRIES-1:0] seen_now_write_back;
  logic                        answer_taken;
  logic                        release_seen;
  logic                        answer_bi;
  logic                        seen_write_back;
  logic                        late_evict;
  logic                        late_evict_bi;
  logic                        late_write_back;
  logic                        late_write_back_bi;

  always_comb begin
    seen_now            = '0;
    seen_now_write_back = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
        if (relseen_valid[lane] && relseen_entries[lane][entry]) begin
          seen_now[entry][relseen_core[lane]] = 1'b1;
          seen_now_write_back[entry][relseen_core[lane]] = (rel_opcode_s4[lane] == REL_WRITE_BACK);
        end
      end
    end
  end

  always_comb begin
    pending_unseen_next = pending_unseen_q & ~seen_now;
    if (snp_start_valid) begin
      pending_unseen_next[snp_start_entry] = '0;
    end
    if (answer_taken && (srsp_kind == SRSP_RELEASE_PENDING) && !release_seen) begin
      pending_unseen_next[srsp_entry][srsp_core] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_bi_q        <= '0;
      seen_write_back_q <= '0;
      pending_unseen_q  <= '0;
    end else begin
      if (snp_start_valid) begin
        entry_bi_q[snp_start_entry] <= snp_start_bi;
      end
      seen_write_back_q <= (seen_write_back_q & ~seen_now) | (seen_now_write_back & seen_now);
      pending_unseen_q  <= pending_unseen_next;
    end
  end

  assign answer_taken    = srsp_take && srsp_expected;
  assign release_seen    = relseen[srsp_entry][srsp_core];
  assign answer_bi       = entry_bi_q[srsp_entry];
  assign seen_write_back = seen_write_back_q[srsp_entry][srsp_core];

  // release after pending answer
  always_comb begin
    late_evict         = 1'b0;
    late_evict_bi      = 1'b0;
    late_write_back    = 1'b0;
    late_write_back_bi = 1'b0;
    for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (seen_now[entry][core] && pending_unseen_q[entry][core]) begin
          if (entry_bi_q[entry]) begin
            late_evict_bi    = late_evict_bi || !seen_now_write_back[entry][core];
            late_write_back_bi = late_write_back_bi || seen_now_write_back[entry][core];
          end else begin
            late_evict    = late_evict || !seen_now_write_back[entry][core];
            late_write_back = late_write_back || seen_now_write_back[entry][core];
          end
        end
      end
    end
  end

  // RelComp before the snoop, then snoop before RelComp with the release looked up or not yet
  cover_cross_snoop_write_back_relcomp_first :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && !answer_bi && (srsp_kind == SRSP_NO_COPY) && release_seen && seen_write_back);
  cover_cross_snoop_write_back_pending_seen :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && !answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && release_seen && seen_write_back);
  cover_cross_snoop_write_back_pending_unseen :
  cover property (@(posedge clk) disable iff (!checks_on) late_write_back);
  cover_cross_snoop_evict_relcomp_first :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && !answer_bi && (srsp_kind == SRSP_NO_COPY) && release_seen && !seen_write_back);
  cover_cross_snoop_evict_pending_seen :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && !answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && release_seen && !seen_write_back);
  cover_cross_snoop_evict_pending_unseen :
  cover property (@(posedge clk) disable iff (!checks_on) late_evict);
  cover_corner_cross_bi_write_back_relcomp_first :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && answer_bi && (srsp_kind == SRSP_NO_COPY) && release_seen && seen_write_back);
  cover_corner_cross_bi_write_back_pending_seen :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && release_seen && seen_write_back);
  cover_corner_cross_bi_write_back_pending_unseen :
  cover property (@(posedge clk) disable iff (!checks_on) late_write_back_bi);
  cover_corner_cross_bi_evict_relcomp_first :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && answer_bi && (srsp_kind == SRSP_NO_COPY) && release_seen && !seen_write_back);
  cover_corner_cross_bi_evict_pending_seen :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_taken && answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && release_seen && !seen_write_back);
  cover_corner_cross_bi_evict_pending_unseen :
  cover property (@(posedge clk) disable iff (!checks_on) late_evict_bi);

  // SNOOP ANSWERS
  // Counted at the last transfer of an expected answer. Only an E or M copy can give data, so a
  // holder that is not the snooped owner gives data only for a line the filter lost track of.
  logic answer_end;
  logic answer_data;

  assign answer_end  = srsp_end && srsp_expected;
  assign answer_data = (srsp_kind == SRSP_DATA_SHARED) || (srsp_kind == SRSP_DATA_INVALID);

  cover_srsp_owner_no_copy :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && srsp_owner && (srsp_kind == SRSP_NO_COPY));
  cover_srsp_owner_data_shared_clean :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && srsp_owner && (srsp_kind == SRSP_DATA_SHARED) && !srsp_dirty);
  cover_srsp_owner_data_shared_dirty :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && srsp_owner && (srsp_kind == SRSP_DATA_SHARED) && srsp_dirty);
  cover_srsp_owner_data_invalid_clean :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && srsp_owner && (srsp_kind == SRSP_DATA_INVALID) && !srsp_dirty);
  cover_srsp_owner_data_invalid_dirty :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && srsp_owner && (srsp_kind == SRSP_DATA_INVALID) && srsp_dirty);
  cover_srsp_owner_release_pending :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && srsp_owner && (srsp_kind == SRSP_RELEASE_PENDING));
  cover_srsp_sharer_no_copy :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && !srsp_owner && (srsp_kind == SRSP_NO_COPY));
  cover_srsp_sharer_shared :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && !srsp_owner && (srsp_kind == SRSP_SHARED));
  cover_srsp_sharer_release_pending :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && !srsp_owner && (srsp_kind == SRSP_RELEASE_PENDING));
  cover_srsp_sharer_data_clean :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && !srsp_owner && answer_data && !srsp_dirty);
  cover_srsp_sharer_data_dirty :
  cover property (@(posedge clk) disable iff (!checks_on)
      answer_end && !srsp_owner && answer_data && srsp_dirty);

  // S2 FORWARDING
  // Distance is counted in cycles from the op ahead on the same set: it sits in S3, S4 or has just
  // written the RAM.
  cover_forward_distance_1 :
  cover property (@(posedge clk) disable iff (!checks_on) (s2_read & s2_merge_next) != '0);
  cover_forward_distance_2 :
  cover property (@(posedge clk) disable iff (!checks_on) (s2_read & s2_from_s4) != '0);
  cover_forward_distance_3 :
  cover property (@(posedge clk) disable iff (!checks_on) (s2_read & s2_from_s5 & ~s2_from_s4) != '0);

  // TRACKER HAZARDS
  cover_search_free_before_s4 :
  cover property (@(posedge clk) disable iff (!checks_on) search_freed);
  cover_bi_kept_for_older_waiter :
  cover property (@(posedge clk) disable iff (!checks_on) lookup_valid && lookup_park_for_bi && bi_for_older);
  cover_bi_waits_for_request :
  cover property (@(posedge clk) disable iff (!checks_on) bi_blocked_birth);

  // MEMORY READS
  cover_mem_s3_and_tracker_read :
  cover property (@(posedge clk) disable iff (!checks_on) mem_s3_read && mem_trk_read);
  cover_mem_read_waits_for_b :
  cover property (@(posedge clk) disable iff (!checks_on) mem_read_after_write);

  // SWEEP PASS WAIT
  // Stage A's wait counter also counts the cycles in which the LLC pool holds every pass back, and
  // it holds at the limit only then. A pass that may be offered is taken once the count is there.
  a_pass_wait_never_holds :
  assert property (@(posedge clk) disable iff (!checks_on) !(pass_waiting && (pass_wait == PASS_WAIT_MAX)));

  // UNREACHABLE ARMS
  // The free of a sweep BI picked with empty targets is excluded from line and branch coverage, and
  // this assertion keeps the reason checked. A sweep BI is born only with targets, and its targets
  // change only at its next birth.
  a_sweep_bi_never_empty :
  assert property (@(posedge clk) disable iff (!checks_on) !sweep_bi_empty_pick);

  // SWEEP TAG ERROR
  logic sweep_uncorrected;

  assign sweep_uncorrected = (op_kind_s4[1] == OP_SWP) &&
      ((second_err_valid[0] && (second_err_cls[0] == ERR_ECC_UNCORRECTED)) ||
       (second_err_valid[1] && (second_err_cls[1] == ERR_ECC_UNCORRECTED)));

  cover_corner_sweep_uncorrected :
  cover property (@(posedge clk) disable iff (!checks_on) sweep_uncorrected);

  /* verilator lint_on SYNCASYNCNET */

endmodule
