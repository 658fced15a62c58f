// Assertions on the snoop-filter pipeline.

// The checker takes whole port structs and reads only the fields that its properties need.
/* verilator lint_off UNUSEDSIGNAL */
module rwz_sf_pipe_chk
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                           ing_pipe_req_valid,
    input ing_req_t                       ing_pipe_req,
    input logic                           pipe_ing_req_ready,
    input logic                           ing_pipe_rel_valid,
    input ing_rel_t                       ing_pipe_rel,
    input logic                           pipe_ing_rel_ready,
    input logic                           trk_pipe_replay_valid,
    input trk_replay_t                    trk_pipe_replay,
    input logic                           pipe_trk_replay_ready,
    input logic                           trk_pipe_credit,
    input trk_idx_t                       trk_pipe_alloc_entry,
    input logic                           pipe_trk_alloc_valid,
    input trk_alloc_t                     pipe_trk_alloc,
    input logic                           pipe_trk_search_valid_s1,
    input trk_search_t                    pipe_trk_search_s1,
    input logic                           pipe_trk_search2_valid_s1,
    input trk_search_t                    pipe_trk_search2_s1,
    input logic                           trk_pipe_swp_bi_avail_s3,
    input logic                           pipe_trk_update_valid_s4,
    input trk_update_t                    pipe_trk_update_s4,
    input logic                           pipe_trk_update2_valid_s4,
    input trk_update_t                    pipe_trk_update2_s4,
    input logic                           pipe_mem_rd_valid_s3,
    input mem_rd_req_t                    pipe_mem_rd_s3,
    input logic           [          1:0] pipe_rtr_relcomp_valid_s4,
    input rtr_relcomp_t   [          1:0] pipe_rtr_relcomp_s4,
    input logic                           swp_pipe_init_valid,
    input row_idx_t                       swp_pipe_init_row,
    input logic           [SUBARRAYS-1:0] swp_pipe_pass_valid,
    input logic           [SUBARRAYS-1:0] pipe_swp_pass_ready,
    input swp_scope_t                     swp_pipe_scope,
    input logic                           pipe_swp_done_valid_s4,
    input swp_pass_done_t                 pipe_swp_done_s4,
    input logic                           reg_pipe_inj_arm,
    input logic                           pipe_reg_inj_done,
    input logic           [SUBARRAYS-1:0] llc_pipe_pool_ready,
    input logic           [PIPE_ERR_SOURCES-1:0] pipe_err_valid,
    input err_event_t     [PIPE_ERR_SOURCES-1:0] pipe_err,

    // INTERNALS
    input logic                       init_done_q,
    input logic       [          1:0] lane_valid_a,
    input sf_op_t     [          1:0] lane_op_a,
    input logic       [          1:0] valid_s1,
    input sf_op_t     [          1:0] op_s1,
    input logic       [          1:0] valid_s3,
    input sf_op_t     [          1:0] op_s3,
    input logic       [1:0][      1:0] ahead_s3,
    input set_state_t [          1:0] merged_s3,
    input logic       [          1:0] victim_free_s3,
    input way_idx_t   [          1:0] victim_way_s3,
    input way_vec_t   [          1:0] victim_hot_s3,
    input logic       [          1:0] park_s3,
    input logic                       request_s3,
    input logic                       bypass_s3,
    input logic       [          1:0] valid_s4,
    input logic       [          1:0] park_s4,
    input sf_op_t     [          1:0] op_s4,
    input set_write_t [          1:0] write_s4,
    input set_write_t [SUBARRAYS-1:0] fwd_s4,
    input logic       [SUBARRAYS-1:0] tag_wr_en,
    input logic       [SUBARRAYS-1:0] plru_wr_en,
    input logic       [          1:0] plru_write_s3,
    input logic       [SUBARRAYS-1:0] sub_source_s3,
    input logic       [SUBARRAYS-1:0] sub_lane_s3,
    input logic       [SUBARRAYS-1:0] sub_write_lane,
    input logic       [SUBARRAYS-1:0] plru_wr_s4_q,
    input set_idx_t   [SUBARRAYS-1:0] wr_set_s4_q
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS_PER_SUBARRAY - 1);
  localparam int unsigned TRAFFIC = 0;
  localparam int unsigned SECOND = 1;
  localparam int unsigned REL_WAIT_MAX = 2;
  localparam int unsigned PASS_WAIT_MAX = 6;

  logic rel_xfer;
  logic replay_xfer;
  logic req_xfer;
  logic pass_xfer;
  logic traffic_rel_a;
  logic rel_offer;
  logic traffic_offer;
  logic [SUBARRAYS-1:0] pass_offer;

  assign rel_xfer = ing_pipe_rel_valid && pipe_ing_rel_ready;
  assign replay_xfer = trk_pipe_replay_valid && pipe_trk_replay_ready;
  assign req_xfer = ing_pipe_req_valid && pipe_ing_req_ready;
  assign pass_xfer = |(swp_pipe_pass_valid & pipe_swp_pass_ready);
  assign traffic_rel_a = lane_valid_a[TRAFFIC] && (lane_op_a[TRAFFIC].kind == OP_REL);

  // An op is offered once its sub-array's LLC data pool has room for what its S4 may push. The pool
  // may hold a release or an LLC maintenance pass back, which the specification allows, so the
  // bounds below count only the cycles in which the op may be offered. Evicts and filter sweep
  // passes push nothing and need no room.
  assign rel_offer = init_done_q && ing_pipe_rel_valid &&
                     ((ing_pipe_rel.opcode == REL_EVICT) || llc_pipe_pool_ready[ing_pipe_rel.line[LINE_SET_LSB]]);
  assign traffic_offer = init_done_q &&
      (trk_pipe_replay_valid ? llc_pipe_pool_ready[trk_pipe_replay.line[LINE_SET_LSB]] :
                               (ing_pipe_req_valid && trk_pipe_credit &&
                                llc_pipe_pool_ready[ing_pipe_req.line[LINE_SET_LSB]]));
  assign pass_offer = swp_pipe_pass_valid & (swp_pipe_scope.llc ? llc_pipe_pool_ready : '1);

  // WAIT COUNTERS
  logic [1:0] rel_wait_q;
  logic [2:0] pass_wait_q;
  logic [1:0] traffic_rel_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_wait_q        <= '0;
      pass_wait_q       <= '0;
      traffic_rel_run_q <= '0;
    end else begin
      if (rel_offer && !pipe_ing_rel_ready) begin
        rel_wait_q <= (rel_wait_q == 2'd3) ? rel_wait_q : rel_wait_q + 1'b1;
      end else begin
        rel_wait_q <= '0;
      end
      // a pass held back for pool room keeps its count
      if (!init_done_q || !(|swp_pipe_pass_valid) || pass_xfer) begin
        pass_wait_q <= '0;
      end else if ((|pass_offer) && (pass_wait_q != 3'd7)) begin
        pass_wait_q <= pass_wait_q + 1'b1;
      end
      if (traffic_rel_a) begin
        traffic_rel_run_q <= (traffic_rel_run_q == 2'd3) ? traffic_rel_run_q : traffic_rel_run_q + 1'b1;
      end else begin
        traffic_rel_run_q <= '0;
      end
    end
  end

  // S4 SET CONTENTS
  sf_entry_t [1:0][NUM_WAYS-1:0] entry_s4;
  logic [1:0] tags_distinct_s4;
  logic [1:0] requester_present_s4;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tags_distinct_s4[lane]     = 1'b1;
      requester_present_s4[lane] = 1'b0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        entry_s4[lane][w] = write_s4[lane].state.entry[w];
      end
      for (int w = 0; w < NUM_WAYS; w++) begin
        for (int v = w + 1; v < NUM_WAYS; v++) begin
          if (entry_s4[lane][w].valid && entry_s4[lane][v].valid &&
              (entry_s4[lane][w].tag == entry_s4[lane][v].tag)) begin
            tags_distinct_s4[lane] = 1'b0;
          end
        end
        if (entry_s4[lane][w].valid &&
            (entry_s4[lane][w].tag == op_s4[lane].line[LINE_ADDR_W-1:LINE_TAG_LSB]) &&
            entry_s4[lane][w].presence[op_s4[lane].core]) begin
          requester_present_s4[lane] = 1'b1;
        end
      end
    end
  end

  // Assertions sample the reset in disable iff while the design resets its flops asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // STAGE A
  a_traffic_one_source :
  assert property (@(posedge clk) disable iff (!checks_on) !(replay_xfer && req_xfer));

  a_one_pass :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(pipe_swp_pass_ready));

  a_pass_ready_with_valid :
  assert property (@(posedge clk) disable iff (!checks_on) (pipe_swp_pass_ready & ~swp_pipe_pass_valid) == '0);

  a_ops_match_transfers :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (2'(lane_valid_a[TRAFFIC]) + 2'(lane_valid_a[SECOND])) ==
                   (2'(rel_xfer) + 2'(replay_xfer) + 2'(req_xfer) + 2'(pass_xfer)));

  a_lanes_on_different_subarrays :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (&lane_valid_a) |-> lane_op_a[TRAFFIC].line[LINE_SET_LSB] != lane_op_a[SECOND].line[LINE_SET_LSB]);

  a_s1_reads_different_subarrays :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (&valid_s1) |-> op_s1[TRAFFIC].line[LINE_SET_LSB] != op_s1[SECOND].line[LINE_SET_LSB]);

  // Each lane registers stage A's candidates apart and selects in S1. The compare is a case
  // equality because fields that an op kind leaves unused may be unknown in four-state simulation.
  a_s1_op_from_stage_a :
  assert property (@(posedge clk) disable iff (!checks_on)
                   $past(lane_valid_a[TRAFFIC]) |-> (op_s1[TRAFFIC] === $past(lane_op_a[TRAFFIC])));

  a_s1_second_op_from_stage_a :
  assert property (@(posedge clk) disable iff (!checks_on)
                   $past(lane_valid_a[SECOND]) |-> (op_s1[SECOND] === $past(lane_op_a[SECOND])));

  a_second_lane_kinds :
  assert property (@(posedge clk) disable iff (!checks_on)
                   lane_valid_a[SECOND] |-> lane_op_a[SECOND].kind inside {OP_REL, OP_SWP});

  a_traffic_lane_kinds :
  assert property (@(posedge clk) disable iff (!checks_on)
                   lane_valid_a[TRAFFIC] |-> lane_op_a[TRAFFIC].kind != OP_SWP);

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!checks_on) (|lane_valid_a) |-> init_done_q);

  a_init_done_after_last_row :
  assert property (@(posedge clk) disable iff (!checks_on) $rose(
      init_done_q
  ) |-> $past(
      swp_pipe_init_valid && (swp_pipe_init_row == LAST_ROW)
  ));

  a_req_ready_rule :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_ing_req_ready |-> trk_pipe_credit && !trk_pipe_replay_valid);

  // traffic-lane release run
  a_release_run_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (traffic_rel_run_q >= 2'd2) && traffic_offer |-> !traffic_rel_a);

  // release taken within three cycles of being offered
  a_release_wait_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
                   rel_offer && (rel_wait_q == 2'(REL_WAIT_MAX)) |-> pipe_ing_rel_ready);

  // the walker gets a pass within seven cycles in which one may be offered, and never two in
  // consecutive cycles
  a_pass_wait_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
                   init_done_q && (|pass_offer) && (pass_wait_q == 3'(PASS_WAIT_MAX)) |-> pass_xfer);

  a_pass_spacing :
  assert property (@(posedge clk) disable iff (!checks_on) pass_xfer |=> !pass_xfer);

  a_alloc_is_grant :
  assert property (@(posedge clk) disable iff (!checks_on) pipe_trk_alloc_valid == req_xfer);

  a_alloc_payload :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_alloc_valid |-> (pipe_trk_alloc.entry == trk_pipe_alloc_entry) &&
                   (pipe_trk_alloc.line == ing_pipe_req.line) && (pipe_trk_alloc.core == ing_pipe_req.core) &&
                   (pipe_trk_alloc.byp == ing_pipe_req.byp));

  a_release_enters :
  assert property (@(posedge clk) disable iff (!checks_on)
                   rel_xfer |=> (pipe_trk_search_valid_s1 && (pipe_trk_search_s1.kind == OP_REL) &&
                                 (pipe_trk_search_s1.line == $past(
      ing_pipe_rel.line
  ))) || (pipe_trk_search2_valid_s1 && (pipe_trk_search2_s1.line == $past(
      ing_pipe_rel.line
  ))));

  // ONE UPDATE PER OP, THREE CYCLES AFTER ITS SEARCH
  a_search_follows_accept :
  assert property (@(posedge clk) disable iff (!checks_on) pipe_trk_search_valid_s1 == $past(
      lane_valid_a[TRAFFIC]
  ));

  a_search2_every_second_lane_op :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_search2_valid_s1 == valid_s1[SECOND]);

  a_update_per_search :
  assert property (@(posedge clk) disable iff (!checks_on) pipe_trk_update_valid_s4 == $past(
      pipe_trk_search_valid_s1, 3
  ));

  a_update2_per_op :
  assert property (@(posedge clk) disable iff (!checks_on) pipe_trk_update2_valid_s4 == $past(
      valid_s1[SECOND], 3
  ));

  a_update_matches_search :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 |->
                   (pipe_trk_update_s4.line == $past(
      pipe_trk_search_s1.line, 3
  )) && (pipe_trk_update_s4.kind == $past(
      pipe_trk_search_s1.kind, 3
  )) && (pipe_trk_update_s4.kind == OP_REL || pipe_trk_update_s4.entry == $past(
      pipe_trk_search_s1.entry, 3
  )));

  a_update2_release_matches_search :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update2_valid_s4 && (pipe_trk_update2_s4.kind == OP_REL) |->
                   $past(
      pipe_trk_search2_valid_s1, 3
  ) && (pipe_trk_update2_s4.line == $past(
      pipe_trk_search2_s1.line, 3
  )));

  a_update2_kinds :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update2_valid_s4 |-> (pipe_trk_update2_s4.kind inside {OP_REL, OP_SWP}) &&
                   !pipe_trk_update2_s4.park && !pipe_trk_update2_s4.mem_read_s3);

  a_relcomp_with_release :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (pipe_rtr_relcomp_valid_s4[TRAFFIC] == (pipe_trk_update_valid_s4 && pipe_trk_update_s4.kind == OP_REL)) &&
                   (pipe_rtr_relcomp_valid_s4[SECOND] == (pipe_trk_update2_valid_s4 && pipe_trk_update2_s4.kind == OP_REL)));

  a_relcomp_core :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (!pipe_rtr_relcomp_valid_s4[TRAFFIC] || (pipe_rtr_relcomp_s4[TRAFFIC].core == pipe_trk_update_s4.rel_core)) &&
                   (!pipe_rtr_relcomp_valid_s4[SECOND] || (pipe_rtr_relcomp_s4[SECOND].core == pipe_trk_update2_s4.rel_core)));

  a_done_per_pass :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_swp_done_valid_s4 == (pipe_trk_update2_valid_s4 && pipe_trk_update2_s4.kind == OP_SWP));

  // SWEEP BIS
  a_sweep_bi_had_entry :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update2_valid_s4 && pipe_trk_update2_s4.bi_valid |->
                   $past(
      trk_pipe_swp_bi_avail_s3
  ) && pipe_trk_update2_s4.bi_sweep && (pipe_trk_update2_s4.bi_targets != '0));

  a_sweep_bi_opcode :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update2_valid_s4 && pipe_trk_update2_s4.bi_valid |->
                   pipe_trk_update2_s4.bi_snp_opcode == (swp_pipe_scope.clean_only ? SNP_SHARED : SNP_INVALID));

  a_traffic_bi_not_sweep :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.bi_valid |-> !pipe_trk_update_s4.bi_sweep);

  // PARKING
  a_release_never_parks :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.kind == OP_REL |-> !pipe_trk_update_s4.park);

  a_park_for_bi_is_park :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.park_for_bi |->
                   pipe_trk_update_s4.park && (pipe_trk_update_s4.kind == OP_REQ));

  a_parked_writes_nothing :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid_s4[TRAFFIC] && park_s4[TRAFFIC] |->
                   !tag_wr_en[op_s4[TRAFFIC].line[LINE_SET_LSB]] && !plru_wr_en[op_s4[TRAFFIC].line[LINE_SET_LSB]]);

  a_bypass_writes_nothing :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid_s4[TRAFFIC] && (op_s4[TRAFFIC].kind == OP_BYP) |->
                   !tag_wr_en[op_s4[TRAFFIC].line[LINE_SET_LSB]] && !plru_wr_en[op_s4[TRAFFIC].line[LINE_SET_LSB]]);

  a_second_lane_leaves_plru :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid_s4[SECOND] |-> !plru_wr_en[op_s4[SECOND].line[LINE_SET_LSB]]);

  a_parked_logs_nothing :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid_s4[TRAFFIC] && park_s4[TRAFFIC] |-> !pipe_err_valid[0] && !pipe_err_valid[1] && !pipe_err_valid[4]);

  a_parked_no_victim :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.park |->
                   !pipe_trk_update_s4.bi_valid && !pipe_trk_update_s4.mem_read_s3);

  a_park_registered :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 |-> pipe_trk_update_s4.park == park_s4[TRAFFIC]);

  a_read_never_parked :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_mem_rd_valid_s3 |-> valid_s3[TRAFFIC] && (request_s3 || bypass_s3) && !park_s3[TRAFFIC]);

  a_bypass_read_piece_only :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_mem_rd_valid_s3 |-> (pipe_mem_rd_s3.byp == bypass_s3));

  a_read_reported :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_mem_rd_valid_s3 |=> pipe_trk_update_valid_s4 && pipe_trk_update_s4.mem_read_s3 &&
                   (pipe_trk_update_s4.entry == $past(
      pipe_mem_rd_s3.entry
  )) && (pipe_trk_update_s4.kind == OP_BYP || pipe_trk_update_s4.need_data) &&
      !pipe_trk_update_s4.owner_snooped);

  a_read_only_from_s3 :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.mem_read_s3 |-> $past(
      pipe_mem_rd_valid_s3
  ));

  a_write_piece_reads_nothing :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_trk_update_valid_s4 && (pipe_trk_update_s4.kind == OP_BYP) && op_s4[TRAFFIC].byp_write |->
                   !pipe_trk_update_s4.mem_read_s3);

  // FORWARDING AND EAGER UPDATE
  a_one_source_per_subarray :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (write_s4[TRAFFIC].valid && write_s4[SECOND].valid) |->
                   write_s4[TRAFFIC].set[0] != write_s4[SECOND].set[0]);

  // the source chosen a cycle early is the lane op that is in S4 on the sub-array
  a_source_matches_lane :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (fwd_s4[0].valid == ((write_s4[TRAFFIC].valid && !write_s4[TRAFFIC].set[0]) ||
                                        (write_s4[SECOND].valid && !write_s4[SECOND].set[0]))) &&
                   (fwd_s4[1].valid == ((write_s4[TRAFFIC].valid && write_s4[TRAFFIC].set[0]) ||
                                        (write_s4[SECOND].valid && write_s4[SECOND].set[0]))) &&
                   (!fwd_s4[0].valid || !fwd_s4[0].set[0]) && (!fwd_s4[1].valid || fwd_s4[1].set[0]));

  a_tags_distinct :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (!write_s4[TRAFFIC].valid || tags_distinct_s4[TRAFFIC]) &&
                   (!write_s4[SECOND].valid || tags_distinct_s4[SECOND]));

  a_requester_recorded :
  assert property (@(posedge clk) disable iff (!checks_on)
                   write_s4[TRAFFIC].valid && (op_s4[TRAFFIC].kind == OP_REQ) |-> requester_present_s4[TRAFFIC]);

  a_releaser_removed :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (!(valid_s4[TRAFFIC] && (op_s4[TRAFFIC].kind == OP_REL)) || !requester_present_s4[TRAFFIC]) &&
                   (!(valid_s4[SECOND] && (op_s4[SECOND].kind == OP_REL)) || !requester_present_s4[SECOND]));

  a_init_alone :
  assert property (@(posedge clk) disable iff (!checks_on) swp_pipe_init_valid |-> !(|valid_s4));

  // ERRORS
  a_ecc_classes :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (!pipe_err_valid[0] || (pipe_err[0].cls == ERR_ECC_CORRECTED)) &&
                   (!pipe_err_valid[1] || (pipe_err[1].cls == ERR_ECC_UNCORRECTED)) &&
                   (!pipe_err_valid[2] || (pipe_err[2].cls == ERR_ECC_CORRECTED)) &&
                   (!pipe_err_valid[3] || (pipe_err[3].cls == ERR_ECC_UNCORRECTED)) &&
                   (!pipe_err_valid[4] || (pipe_err[4].cls inside {ERR_DOMAIN, ERR_PROTOCOL})));

  a_err_count :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (!pipe_err_valid[4] || (pipe_err[4].count == ERR_COUNT_W'(1))) &&
                   (!pipe_err_valid[0] || ((pipe_err[0].count != '0) && (pipe_err[0].bank == BANK))) &&
                   (!pipe_err_valid[1] || ((pipe_err[1].count != '0) && (pipe_err[1].bank == BANK))) &&
                   (!pipe_err_valid[2] || ((pipe_err[2].count != '0) && (pipe_err[2].bank == BANK))) &&
                   (!pipe_err_valid[3] || ((pipe_err[3].count != '0) && (pipe_err[3].bank == BANK))));

  // ECC INJECTION
  // A flip needs ARM in its own cycle. The register check a_inj_clears_when_used makes it one per arm.
  a_inj_once_per_arm :
  assert property (@(posedge clk) disable iff (!checks_on) pipe_reg_inj_done |-> reg_pipe_inj_arm);

  a_inj_on_request_write :
  assert property (@(posedge clk) disable iff (!checks_on)
                   pipe_reg_inj_done |-> write_s4[TRAFFIC].valid && (op_s4[TRAFFIC].kind == OP_REQ) &&
                   tag_wr_en[op_s4[TRAFFIC].line[LINE_SET_LSB]]);

  /* verilator lint_on SYNCASYNCNET */

  // WRITE PORT FLOPS
  // The write ports' own row and pLRU enable flops must match the lane-selected source they stand for.
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_write_port
    logic plru_source_s3;
    logic plru_source_s4_q;

    assign plru_source_s3 = sub_source_s3[sub] && (sub_lane_s3[sub] ? plru_write_s3[SECOND] :
                                                                      plru_write_s3[TRAFFIC]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plru_source_s4_q <= 1'b0;
      end else begin
        plru_source_s4_q <= plru_source_s3;
      end
    end

    a_plru_write_source :
    assert property (@(posedge clk) disable iff (!checks_on) plru_wr_s4_q[sub] == plru_source_s4_q);

    a_plru_write_lookups :
    assert property (@(posedge clk) disable iff (!checks_on)
      plru_wr_s4_q[sub] == (fwd_s4[sub].valid && (sub_write_lane[sub] == 1'(TRAFFIC)) &&
                            (op_s4[TRAFFIC].kind == OP_REQ)));

    a_write_row_source :
    assert property (@(posedge clk) disable iff (!checks_on)
      fwd_s4[sub].valid |-> (wr_set_s4_q[sub] == fwd_s4[sub].set));
  end

  // OP AHEAD
  // S2 finds the op that stands directly ahead on the same set, for the merge and the pin and
  // activation corrections in S3.
  for (genvar lane = 0; lane < 2; lane++) begin : g_ahead
    for (genvar ahead = 0; ahead < 2; ahead++) begin : g_from
      a_ahead_on_same_set :
      assert property (@(posedge clk) disable iff (!checks_on)
                       valid_s3[lane] |-> (ahead_s3[lane][ahead] ==
                           (valid_s4[ahead] && !park_s4[ahead] &&
                            (op_s4[ahead].line[LINE_TAG_LSB-1:LINE_SET_LSB] ==
                             op_s3[lane].line[LINE_TAG_LSB-1:LINE_SET_LSB]))));
    end
  end

  // VICTIM
  // The traffic victim is chosen on each merge source apart, and must equal the choice on the
  // merged set.
  way_vec_t merged_valid;
  logic merged_free;
  way_idx_t merged_way;
  way_vec_t merged_hot;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      merged_valid[w] = merged_s3[TRAFFIC].entry[w].valid;
    end
  end

  rwz_sf_replace u_merged_victim (
      .way_valid (merged_valid),
      .sharers   (merged_s3[TRAFFIC].sharers),
      .plru      (merged_s3[TRAFFIC].plru),
      .free_found(merged_free),
      .way       (merged_way),
      .way_hot   (merged_hot)
  );

  a_victim_of_merged_set :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid_s3[TRAFFIC] |-> ((victim_free_s3[TRAFFIC] == merged_free) &&
                                          (victim_way_s3[TRAFFIC] == merged_way) &&
                                          (victim_hot_s3[TRAFFIC] == merged_hot)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
