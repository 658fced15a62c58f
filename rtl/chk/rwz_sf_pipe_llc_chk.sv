// Assertions on the LLC ports of the snoop-filter pipeline.

// The checker takes whole port structs and reads only the fields that its properties need.
/* verilator lint_off UNUSEDSIGNAL */
module rwz_sf_pipe_llc_chk
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
#(
    parameter int unsigned HOLD_PORTS = 3
) (
    input logic clk,
    input logic rst_n,

    input llc_pool_cnt_t  [ SUBARRAYS-1:0]                      pipe_llc_pool_take_a,
    input logic           [ SUBARRAYS-1:0]                      llc_pipe_pool_ready,
    input logic           [HOLD_PORTS-1:0]                      pipe_llc_hold_valid_s3,
    input llc_data_hold_t [HOLD_PORTS-1:0]                      pipe_llc_hold_s3,
    input llc_pool_cnt_t  [ SUBARRAYS-1:0]                      pipe_llc_pool_give_s4,
    input logic           [ SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_valid_s4,
    input llc_data_op_t   [ SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_s4,
    input logic           [           1:0]                      mem_pipe_wb_free,
    input logic           [           1:0]                      pipe_mem_wb_take_valid_s3,
    input logic           [           1:0]                      pipe_mem_wb_join_valid_s3,
    input logic                                                 pipe_mem_rd_valid_s3,
    input mem_rd_req_t                                          pipe_mem_rd_s3,
    input logic                                                 ing_pipe_req_valid,
    input ing_req_t                                             ing_pipe_req,
    input logic                                                 ing_pipe_rel_valid,
    input ing_rel_t                                             ing_pipe_rel,
    input logic                                                 trk_pipe_replay_valid,
    input trk_replay_t                                          trk_pipe_replay,
    input logic                                                 trk_pipe_credit,
    input logic           [ SUBARRAYS-1:0]                      swp_pipe_pass_valid,
    input swp_scope_t                                           swp_pipe_scope,

    // INTERNALS
    input logic               init_done_q,
    input logic         [1:0] valid_s3,
    input sf_op_t       [1:0] op_s3,
    input set_state_t   [1:0] merged_s3,
    input swp_scope_t         scope_q,
    input llc_way_vec_t [1:0] llc_range_vec_s3
);

  localparam int unsigned TAKE_TO_GIVE = 4;  // stage A to S4, the pipeline never stalls
  localparam int unsigned QUEUE_OP_CYCLES = 4;  // buffer read, line and issue, then the other sub-array
  // the whole in-order queue ahead at QUEUE_OP_CYCLES an op, after the takes still in flight
  localparam int unsigned POOL_WAIT_MAX = LLC_QUEUE_DEPTH * QUEUE_OP_CYCLES + TAKE_TO_GIVE + 1;
  localparam int unsigned POOL_WAIT_W = $clog2(POOL_WAIT_MAX + 1);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // POOL BALANCE
  // Every op gives back at S4 exactly what stage A reserved for it, and pushes no more.
  llc_pool_cnt_t [TAKE_TO_GIVE-1:0][SUBARRAYS-1:0] take_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_q <= '0;
    end else begin
      take_history_q <= {take_history_q[TAKE_TO_GIVE-2:0], pipe_llc_pool_take_a};
    end
  end

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    a_give_matches_take :
    assert property (@(posedge clk) disable iff (!checks_on)
                     pipe_llc_pool_give_s4[sub] == take_history_q[TAKE_TO_GIVE-1][sub]);

    a_take_with_ready :
    assert property (@(posedge clk) disable iff (!checks_on)
                     (pipe_llc_pool_take_a[sub] != '0) |-> llc_pipe_pool_ready[sub]);

    a_push_within_give :
    assert property (@(posedge clk) disable iff (!checks_on)
                     (2'(pipe_llc_push_valid_s4[sub][0]) + 2'(pipe_llc_push_valid_s4[sub][1])) <=
                     2'(pipe_llc_pool_give_s4[sub]));

    a_push_first_port :
    assert property (@(posedge clk) disable iff (!checks_on)
                     pipe_llc_push_valid_s4[sub][1] |-> pipe_llc_push_valid_s4[sub][0]);
  end

  // POOL HOLD
  // Stage A offers nothing that needs a place while the pool has no room, so the reservations drain
  // and the queue issues at its own pace. An op that waits must see room within the bound.
  logic [SUBARRAYS-1:0] pool_waiter;
  logic [SUBARRAYS-1:0][POOL_WAIT_W-1:0] pool_full_q;

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      pool_waiter[sub] = init_done_q &&
          ((ing_pipe_rel_valid && (ing_pipe_rel.opcode != REL_EVICT) &&
            (ing_pipe_rel.line[LINE_SET_LSB] == sub[0])) ||
           (trk_pipe_replay_valid && (trk_pipe_replay.line[LINE_SET_LSB] == sub[0])) ||
           (!trk_pipe_replay_valid && ing_pipe_req_valid && trk_pipe_credit &&
            (ing_pipe_req.line[LINE_SET_LSB] == sub[0])) ||
           (swp_pipe_pass_valid[sub] && swp_pipe_scope.llc));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_full_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        if (!init_done_q || llc_pipe_pool_ready[sub]) begin
          pool_full_q[sub] <= '0;
        end else if (pool_full_q[sub] != POOL_WAIT_W'(POOL_WAIT_MAX)) begin
          pool_full_q[sub] <= pool_full_q[sub] + 1'b1;
        end
      end
    end
  end

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_hold
    a_pool_hold_bounded :
    assert property (@(posedge clk) disable iff (!checks_on)
                     (pool_waiter[sub] && !llc_pipe_pool_ready[sub]) |->
                     (pool_full_q[sub] < POOL_WAIT_W'(POOL_WAIT_MAX)));
  end

  // WRITEBACK SLOTS
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_take_only_free_slot :
    assert property (@(posedge clk) disable iff (!checks_on)
                     pipe_mem_wb_take_valid_s3[lane] |-> mem_pipe_wb_free[lane]);
  end

  // EARLY RANGE COMPARE
  // The lane compares the ways with the range in S2, so the vector at S3 must match the merged ways
  // against the scope of the cycle before. A maintenance pass must see one scope in both cycles.
  swp_scope_t scope_s2_q;
  llc_way_vec_t [1:0] range_expected;

  always_ff @(posedge clk) begin
    scope_s2_q <= scope_q;
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int w = 0; w < LLC_WAYS; w++) begin
        page_t page;
        page = page_t'(line_addr_t'({merged_s3[lane].llc_entry[w].tag,
                                     op_s3[lane].line[LINE_TAG_LSB-1:0]}) >> (PAGE_LSB - LINE_OFFSET_W));
        range_expected[lane][w] = merged_s3[lane].llc_entry[w].valid && (page >= scope_s2_q.base) &&
                                  (page <= scope_s2_q.limit);
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_range
    a_range_matches_merged :
    assert property (@(posedge clk) disable iff (!checks_on)
                     valid_s3[lane] |-> (llc_range_vec_s3[lane] == range_expected[lane]));
  end

  a_pass_scope_settled :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid_s3[1] && (op_s3[1].kind == OP_SWP) && scope_q.llc) |->
                   (scope_q == scope_s2_q));

  // ENTRY PLACES
  // BI places reach ports 1 and 2 a cycle after their S3. A request place on port 0 must differ from
  // them in set or way, and from the BI places that its own S3 made, which show a cycle later.
  logic           place_valid_q;
  llc_data_hold_t place_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= pipe_llc_hold_valid_s3[0];
    end
  end

  always_ff @(posedge clk) begin
    place_q <= pipe_llc_hold_s3[0];
  end

  for (genvar port = 1; port < HOLD_PORTS; port++) begin : g_place
    a_places_distinct :
    assert property (@(posedge clk) disable iff (!checks_on)
                     (pipe_llc_hold_valid_s3[0] && pipe_llc_hold_valid_s3[port]) |->
                     ((pipe_llc_hold_s3[0].set != pipe_llc_hold_s3[port].set) ||
                      (pipe_llc_hold_s3[0].way != pipe_llc_hold_s3[port].way)));

    a_places_distinct_same_s3 :
    assert property (@(posedge clk) disable iff (!checks_on)
                     (place_valid_q && pipe_llc_hold_valid_s3[port]) |->
                     ((place_q.set != pipe_llc_hold_s3[port].set) ||
                      (place_q.way != pipe_llc_hold_s3[port].way)));
  end

  a_flagged_read_is_bypass :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (pipe_mem_rd_valid_s3 && pipe_mem_rd_s3.llc_hit) |-> pipe_mem_rd_s3.byp);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
