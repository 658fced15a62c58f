// Snoop-filter pipeline of one bank.
module rwz_sf_pipe
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0,
    parameter int unsigned HOLD_PORTS = 3  // LLC places a cycle: request, its victim's BI, sweep BI
) (
    input logic clk,
    input logic rst_n,

    // STAGE A SOURCES
    input  logic        ing_pipe_req_valid,
    input  ing_req_t    ing_pipe_req,
    output logic        pipe_ing_req_ready,
    input  logic        ing_pipe_rel_valid,
    input  ing_rel_t    ing_pipe_rel,
    output logic        pipe_ing_rel_ready,
    input  logic        trk_pipe_replay_valid,
    input  trk_replay_t trk_pipe_replay,
    output logic        pipe_trk_replay_ready,

    // ADMISSION
    input  logic       trk_pipe_credit,
    input  trk_idx_t   trk_pipe_alloc_entry,
    output logic       pipe_trk_alloc_valid,
    output trk_alloc_t pipe_trk_alloc,

    // DOMAIN POLICY
    input core_vec_t [NUM_CORES-1:0] dec_pipe_core_dmask,
    input logic                      dec_pipe_strict,

    // HAZARD CAM
    output logic        pipe_trk_search_valid_s1,
    output trk_search_t pipe_trk_search_s1,
    input  logic        trk_pipe_hazard_s3,
    input  logic        trk_pipe_bi_avail_s3,
    output logic        pipe_trk_search2_valid_s1,
    output trk_search_t pipe_trk_search2_s1,
    input  logic        trk_pipe_swp_bi_avail_s3,

    // OUTCOME
    output logic               pipe_trk_update_valid_s4,
    output trk_update_t        pipe_trk_update_s4,
    output logic               pipe_trk_update2_valid_s4,
    output trk_update_t        pipe_trk_update2_s4,
    output logic               pipe_mem_rd_valid_s3,
    output mem_rd_req_t        pipe_mem_rd_s3,
    output logic         [1:0] pipe_rtr_relcomp_valid_s4,
    output rtr_relcomp_t [1:0] pipe_rtr_relcomp_s4,

    // SWEEP WALKER
    input  logic                           swp_pipe_init_valid,
    input  row_idx_t                       swp_pipe_init_row,
    input  logic           [SUBARRAYS-1:0] swp_pipe_pass_valid,
    input  row_idx_t       [SUBARRAYS-1:0] swp_pipe_pass_row,
    input  logic           [SUBARRAYS-1:0] swp_pipe_pass_force,
    output logic           [SUBARRAYS-1:0] pipe_swp_pass_ready,
    input  swp_scope_t                     swp_pipe_scope,
    output logic                           pipe_swp_done_valid_s4,
    output swp_pass_done_t                 pipe_swp_done_s4,

    // ECC INJECTION
    input  logic         reg_pipe_inj_arm,
    input  sf_codeword_t reg_pipe_inj_mask,
    output logic         pipe_reg_inj_done,

    // ERRORS
    output logic       [PIPE_ERR_SOURCES-1:0] pipe_err_valid,
    output err_event_t [PIPE_ERR_SOURCES-1:0] pipe_err,

    // LLC TAG INJECTION
    input  logic              reg_pipe_llc_inj_arm,
    input  llc_tag_codeword_t reg_pipe_llc_inj_mask,
    output logic              pipe_reg_llc_inj_done,

    // LLC TAG ERRORS
    output logic           [LLC_TAG_ERR_SOURCES-1:0] pipe_llc_err_valid,
    output llc_err_event_t [LLC_TAG_ERR_SOURCES-1:0] pipe_llc_err,

    // LLC DECISION
    input  logic               reg_pipe_llc_alloc_dis,
    input  llc_way_vec_t       trk_pipe_llc_pinned_s3,
    input  llc_way_vec_t       trk_pipe_llc_pinned2_s3,
    input  logic               trk_pipe_llc_active_s3,    // an ACTIVE entry holds the line
    input  logic               trk_pipe_llc_active2_s3,
    input  trk_idx_t           trk_pipe_bi_entry_s4,      // entry of the traffic BI born in S4
    input  trk_idx_t           trk_pipe_swp_bi_entry_s4,  // entry of the sweep BI born in S4
    output llc_count_t   [1:0] pipe_reg_llc_count_s4,

    // LLC DATA UNIT
    output llc_pool_cnt_t  [ SUBARRAYS-1:0]                      pipe_llc_pool_take_a,
    input  logic           [ SUBARRAYS-1:0]                      llc_pipe_pool_ready,
    output logic           [HOLD_PORTS-1:0]                      pipe_llc_hold_valid_s3,
    output llc_data_hold_t [HOLD_PORTS-1:0]                      pipe_llc_hold_s3,
    output llc_pool_cnt_t  [ SUBARRAYS-1:0]                      pipe_llc_pool_give_s4,
    output logic           [ SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_valid_s4,
    output llc_data_op_t   [ SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_s4,

    // WRITEBACK SLOTS
    input  logic     [1:0] mem_pipe_wb_free,
    input  wb_slot_t [1:0] mem_pipe_wb_slot,
    output logic     [1:0] pipe_mem_wb_may_take_s3,
    output logic     [1:0] pipe_mem_wb_take_valid_s3,
    output wb_take_t [1:0] pipe_mem_wb_take_s3,
    output logic     [1:0] pipe_mem_wb_join_valid_s3,
    output wb_join_t [1:0] pipe_mem_wb_join_s3
);

  localparam int unsigned LANES = 2;
  localparam int unsigned TRAFFIC = 0;
  localparam int unsigned SECOND = 1;
  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS_PER_SUBARRAY - 1);
  localparam int unsigned ERR_POLICY = PIPE_ERR_SOURCES - 1;

  // INIT STATE
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (swp_pipe_init_valid && (swp_pipe_init_row == LAST_ROW)) begin
      init_done_q <= 1'b1;
    end
  end

  // STAGE A
  logic          [LANES-1:0] lane_valid_a;
  sf_op_t        [LANES-1:0] lane_op_a;  // read by the checker
  logic          [LANES-1:0] lane_rel_a;
  sf_op_t                    rel_op_a;
  sf_op_t        [LANES-1:0] lane_other_a;
  llc_pool_cnt_t [LANES-1:0] lane_pool_a;

  rwz_sf_stage_a #(
      .BANK(BANK)
  ) u_stage_a (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done_q),
      .ing_pipe_req_valid   (ing_pipe_req_valid),
      .ing_pipe_req         (ing_pipe_req),
      .pipe_ing_req_ready   (pipe_ing_req_ready),
      .ing_pipe_rel_valid   (ing_pipe_rel_valid),
      .ing_pipe_rel         (ing_pipe_rel),
      .pipe_ing_rel_ready   (pipe_ing_rel_ready),
      .trk_pipe_replay_valid(trk_pipe_replay_valid),
      .trk_pipe_replay      (trk_pipe_replay),
      .pipe_trk_replay_ready(pipe_trk_replay_ready),
      .swp_pipe_pass_valid  (swp_pipe_pass_valid),
      .swp_pipe_pass_row    (swp_pipe_pass_row),
      .swp_pipe_pass_force  (swp_pipe_pass_force),
      .pipe_swp_pass_ready  (pipe_swp_pass_ready),
      .trk_pipe_credit      (trk_pipe_credit),
      .trk_pipe_alloc_entry (trk_pipe_alloc_entry),
      .pipe_trk_alloc_valid (pipe_trk_alloc_valid),
      .pipe_trk_alloc       (pipe_trk_alloc),
      .dec_pipe_strict      (dec_pipe_strict),
      .llc_pipe_pool_ready  (llc_pipe_pool_ready),
      .llc_pass             (swp_pipe_scope.llc),
      .pipe_llc_pool_take_a (pipe_llc_pool_take_a),
      .lane_pool_a          (lane_pool_a),
      .lane_valid_a         (lane_valid_a),
      .lane_op_a            (lane_op_a),
      .lane_rel_a           (lane_rel_a),
      .rel_op_a             (rel_op_a),
      .lane_other_a         (lane_other_a)
  );

  // DOMAIN MASKS
  // The masks of stage A's cycle are kept for S1, where each lane picks its requester's. Stage A
  // itself would pick by a core index that comes late out of the ingress arbiter.
  // The copy is taken in every cycle. Only an op that was in stage A a cycle earlier reads it, so an
  // enable from the late stage A valid would change nothing but load its 256 bits.
  core_vec_t [NUM_CORES-1:0] core_dmask_s1_q;

  always_ff @(posedge clk) begin
    core_dmask_s1_q <= dec_pipe_core_dmask;
  end

  // LANES
  // the second lane makes no victim choice
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    LANES-1:0]               victim_free_s3;
  way_idx_t     [    LANES-1:0]               victim_way_s3;
  way_vec_t     [    LANES-1:0]               victim_hot_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    LANES-1:0][LANES-1:0]    ahead_s3;
  logic         [    LANES-1:0]               valid_s1;
  sf_op_t       [    LANES-1:0]               op_s1;
  logic         [    LANES-1:0]               read_s1;
  logic         [    LANES-1:0]               valid_s3;
  sf_op_t       [    LANES-1:0]               op_s3;
  set_state_t   [    LANES-1:0]               merged_s3;
  logic         [    LANES-1:0]               way_write_s3;
  way_idx_t     [    LANES-1:0]               way_s3;
  way_vec_t     [    LANES-1:0]               way_hot_s3;
  sf_entry_t    [    LANES-1:0]               way_entry_s3;
  sharer_cnt_t  [    LANES-1:0]               way_sharers_s3;
  logic         [    LANES-1:0]               plru_write_s3;
  plru_t        [    LANES-1:0]               plru_next_s3;
  logic         [    LANES-1:0]               park_s3;
  logic         [    LANES-1:0]               valid_s4;
  logic         [    LANES-1:0]               park_s4;
  sf_op_t       [    LANES-1:0]               op_s4;
  set_write_t   [    LANES-1:0]               write_s4;
  way_vec_t     [    LANES-1:0]               wr_mask_s4;
  set_state_t   [    LANES-1:0]               lane_state_s4;
  way_idx_t     [    LANES-1:0]               way_s4;
  logic         [    LANES-1:0][ECC_ERR_KINDS-1:0] ecc_valid_s4;
  err_event_t   [    LANES-1:0][ECC_ERR_KINDS-1:0] ecc_s4;

  sf_codeword_t [SUBARRAYS-1:0][NUM_WAYS-1:0] tag_rd_data;
  plru_word_t   [SUBARRAYS-1:0]               plru_rd_data;
  set_write_t   [SUBARRAYS-1:0]               fwd_s4;
  set_write_t   [SUBARRAYS-1:0]               fwd_s5;
  sub_slot_t    [SUBARRAYS-1:0]               occupant_s3;

  // LLC LANE SIGNALS
  llc_tag_codeword_t [SUBARRAYS-1:0][LLC_WAYS-1:0] llc_tag_rd_data;
  llc_plru_t         [SUBARRAYS-1:0]               llc_plru_rd_data;
  llc_entry_t        [    LANES-1:0][LLC_WAYS-1:0] llc_entry_next_s3;
  llc_plru_t         [    LANES-1:0]               llc_plru_next_s3;
  llc_way_vec_t      [    LANES-1:0]               llc_wr_mask_s4;
  logic              [    LANES-1:0]               llc_plru_write_s4;
  llc_way_vec_t      [    LANES-1:0]               llc_alloc_s4;
  logic              [    LANES-1:0][ECC_ERR_KINDS-1:0] llc_ecc_valid_s4;
  llc_err_event_t    [    LANES-1:0][ECC_ERR_KINDS-1:0] llc_ecc_s4;
  llc_way_vec_t      [    LANES-1:0]                    llc_hit_vec_s3;
  llc_way_vec_t      [    LANES-1:0]               llc_range_vec_s3;
  swp_scope_t                                      scope_q;  // sweep scope, registered
  llc_way_vec_t      [    LANES-1:0]               llc_alloc_hot_s3;
  llc_way_vec_t      [    LANES-1:0]               llc_kept_next_s4;
  llc_way_vec_t      [    LANES-1:0]               llc_alloc_range_next_s4;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rwz_sf_lane #(
        .LANES(LANES)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .valid_a          (lane_valid_a[lane]),
        .rel_a            (lane_rel_a[lane]),
        .rel_op_a         (rel_op_a),
        .other_op_a       (lane_other_a[lane]),
        .core_dmask       (core_dmask_s1_q),
        .valid_s1         (valid_s1[lane]),
        .op_s1            (op_s1[lane]),
        .read_s1          (read_s1[lane]),
        .tag_rd_data      (tag_rd_data),
        .plru_rd_data     (plru_rd_data),
        .llc_tag_rd_data  (llc_tag_rd_data),
        .llc_plru_rd_data (llc_plru_rd_data),
        .fwd_s4           (fwd_s4),
        .fwd_s5           (fwd_s5),
        .occupant_s3      (occupant_s3),
        .lane_state_s4    (lane_state_s4),
        .valid_s3         (valid_s3[lane]),
        .op_s3            (op_s3[lane]),
        .merged_s3        (merged_s3[lane]),
        .way_write_s3     (way_write_s3[lane]),
        .way_s3           (way_s3[lane]),
        .way_hot_s3       (way_hot_s3[lane]),
        .way_entry_s3     (way_entry_s3[lane]),
        .way_sharers_s3   (way_sharers_s3[lane]),
        .plru_write_s3    (plru_write_s3[lane]),
        .plru_next_s3     (plru_next_s3[lane]),
        .park_s3          (park_s3[lane]),
        .llc_range_base   (scope_q.base),
        .llc_range_limit  (scope_q.limit),
        .llc_hit_vec_s3   (llc_hit_vec_s3[lane]),
        .llc_range_vec_s3 (llc_range_vec_s3[lane]),
        .llc_alloc_hot_s3 (llc_alloc_hot_s3[lane]),
        .llc_kept_ahead_s4(llc_kept_next_s4),
        .llc_alloc_range_ahead_s4(llc_alloc_range_next_s4),
        .llc_kept_next_s4(llc_kept_next_s4[lane]),
        .llc_alloc_range_next_s4(llc_alloc_range_next_s4[lane]),
        .llc_entry_next_s3(llc_entry_next_s3[lane]),
        .llc_plru_next_s3 (llc_plru_next_s3[lane]),
        .ahead_s3         (ahead_s3[lane]),
        .victim_free_s3   (victim_free_s3[lane]),
        .victim_way_s3    (victim_way_s3[lane]),
        .victim_hot_s3    (victim_hot_s3[lane]),
        .valid_s4         (valid_s4[lane]),
        .park_s4          (park_s4[lane]),
        .op_s4            (op_s4[lane]),
        .write_s4         (write_s4[lane]),
        .wr_mask_s4       (wr_mask_s4[lane]),
        .way_s4           (way_s4[lane]),
        .llc_wr_mask_s4   (llc_wr_mask_s4[lane]),
        .llc_plru_write_s4(llc_plru_write_s4[lane]),
        .llc_alloc_s4     (llc_alloc_s4[lane]),
        .ecc_valid_s4     (ecc_valid_s4[lane]),
        .ecc_s4           (ecc_s4[lane]),
        .llc_ecc_valid_s4 (llc_ecc_valid_s4[lane]),
        .llc_ecc_s4       (llc_ecc_s4[lane])
    );

    assign lane_state_s4[lane] = write_s4[lane].state;
  end

  // S1 SEARCHES
  assign pipe_trk_search_valid_s1  = valid_s1[TRAFFIC];
  assign pipe_trk_search_s1.kind   = op_s1[TRAFFIC].kind;
  assign pipe_trk_search_s1.entry  = op_s1[TRAFFIC].entry;
  assign pipe_trk_search_s1.line   = op_s1[TRAFFIC].line;

  // A sweep pass learns its line in S3, so its search gives only the LLC pins of its set (tag zero).
  assign pipe_trk_search2_valid_s1 = valid_s1[SECOND];
  assign pipe_trk_search2_s1.kind  = op_s1[SECOND].kind;
  assign pipe_trk_search2_s1.entry = '0;
  assign pipe_trk_search2_s1.line  = op_s1[SECOND].line;

  // PER SUB-ARRAY VIEW
  // Each sub-array takes at most one op per cycle, so every stage holds at most one op of it and
  // the lanes' S3 and S4 registers can be regrouped by sub-array.
  logic       [SUBARRAYS-1:0] tag_rd_en;
  row_idx_t   [SUBARRAYS-1:0] tag_rd_row;
  logic       [SUBARRAYS-1:0] fwd_valid_s5_q;
  set_idx_t   [SUBARRAYS-1:0] fwd_set_s5_q;
  set_state_t [SUBARRAYS-1:0] fwd_state_s5_q;
  logic       [SUBARRAYS-1:0] sub_source_s3;  // source leaving S3
  logic       [SUBARRAYS-1:0] sub_filter_s3;  // and its filter part too
  logic       [SUBARRAYS-1:0] fwd_filter_s4_q;
  logic       [SUBARRAYS-1:0] fwd_filter_s5_q;
  logic       [SUBARRAYS-1:0] sub_lane_s3;
  logic       [SUBARRAYS-1:0] fwd_valid_s4_q;
  logic       [SUBARRAYS-1:0] sub_write_lane;  // lane of the S4 source
  set_idx_t   [SUBARRAYS-1:0] wr_set_s3;
  set_idx_t   [SUBARRAYS-1:0] wr_set_s4_q;  // set of the S4 source
  logic       [SUBARRAYS-1:0] plru_wr_s4_q;

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      tag_rd_en[sub]     = 1'b0;
      tag_rd_row[sub]    = '0;
      sub_source_s3[sub] = 1'b0;
      sub_filter_s3[sub] = 1'b0;
      sub_lane_s3[sub]   = 1'b0;
      wr_set_s3[sub]     = '0;
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (read_s1[lane] && (op_s1[lane].line[LINE_SET_LSB] == 1'(sub))) begin
          tag_rd_en[sub]  = 1'b1;
          tag_rd_row[sub] = op_s1[lane].line[LINE_TAG_LSB-1:LINE_SET_LSB+1];
        end
        if (valid_s3[lane] && (op_s3[lane].line[LINE_SET_LSB] == 1'(sub))) begin
          sub_source_s3[sub] = !park_s3[lane];
          sub_filter_s3[sub] = !park_s3[lane] && (op_s3[lane].kind != OP_BYP);
          sub_lane_s3[sub]   = 1'(lane);
          wr_set_s3[sub]     = op_s3[lane].line[LINE_TAG_LSB-1:LINE_SET_LSB];
        end
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      occupant_s3[sub].valid = sub_source_s3[sub];
      occupant_s3[sub].filter = sub_filter_s3[sub];
      occupant_s3[sub].lane = sub_lane_s3[sub];
      occupant_s3[sub].set = wr_set_s3[sub];
    end
  end

  // The source of each sub-array in S4 is chosen a cycle early, so the forwarding in S2 sees a
  // two-way select driven by flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_s4_q  <= '0;
      fwd_filter_s4_q <= '0;
      sub_write_lane  <= '0;
    end else begin
      fwd_valid_s4_q  <= sub_source_s3;
      fwd_filter_s4_q <= sub_filter_s3;
      sub_write_lane  <= sub_lane_s3;
    end
  end

  // The write ports take their row and pLRU enable from their own flops rather than through the lane
  // select, whose flop fans out to every bit of the S4 state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_wr_s4_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        plru_wr_s4_q[sub] <= sub_source_s3[sub] && plru_write_s3[sub_lane_s3[sub]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      wr_set_s4_q[sub] <= wr_set_s3[sub];
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      fwd_s4[sub].valid = fwd_valid_s4_q[sub];
      fwd_s4[sub].filter = fwd_filter_s4_q[sub];
      fwd_s4[sub].set = write_s4[sub_write_lane[sub]].set;
      fwd_s4[sub].state = write_s4[sub_write_lane[sub]].state;
    end
  end

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_fwd
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fwd_valid_s5_q[sub]  <= 1'b0;
        fwd_filter_s5_q[sub] <= 1'b0;
      end else begin
        fwd_valid_s5_q[sub]  <= fwd_s4[sub].valid;
        fwd_filter_s5_q[sub] <= fwd_s4[sub].filter;
      end
    end

    always_ff @(posedge clk) begin
      if (fwd_s4[sub].valid) begin
        fwd_set_s5_q[sub]   <= fwd_s4[sub].set;
        fwd_state_s5_q[sub] <= fwd_s4[sub].state;
      end
    end

    assign fwd_s5[sub].valid = fwd_valid_s5_q[sub];
    assign fwd_s5[sub].filter = fwd_filter_s5_q[sub];
    assign fwd_s5[sub].set = fwd_set_s5_q[sub];
    assign fwd_s5[sub].state = fwd_state_s5_q[sub];
  end

  // ARRAYS
  logic         [SUBARRAYS-1:0]                         tag_wr_en;
  row_idx_t     [SUBARRAYS-1:0]                         tag_wr_row;
  sf_codeword_t [SUBARRAYS-1:0][          NUM_WAYS-1:0] tag_wr_data;
  way_vec_t     [SUBARRAYS-1:0]                         tag_wr_way_mask;
  logic         [SUBARRAYS-1:0]                         plru_wr_en;
  row_idx_t     [SUBARRAYS-1:0]                         plru_wr_row;
  logic         [SUBARRAYS-1:0][PLRU_SETS_PER_WORD-1:0] plru_wr_slots_q;
  plru_t        [SUBARRAYS-1:0]                         plru_wr_data;

  rwz_sf_tag_array u_tag_array (
      .clk        (clk),
      .rd_en      (tag_rd_en),
      .rd_row     (tag_rd_row),
      .rd_data    (tag_rd_data),
      .wr_en      (tag_wr_en),
      .wr_row     (tag_wr_row),
      .wr_data    (tag_wr_data),
      .wr_way_mask(tag_wr_way_mask)
  );

  rwz_sf_plru_array u_plru_array (
      .clk     (clk),
      .rd_en   (tag_rd_en),
      .rd_row  (tag_rd_row),
      .rd_word (plru_rd_data),
      .wr_en   (plru_wr_en),
      .wr_row  (plru_wr_row),
      .wr_slots(plru_wr_slots_q),
      .wr_plru (plru_wr_data)
  );

  // LLC TAG ARRAYS
  // They are read with the filter row by every op, so they share its read enable and row.
  logic              [SUBARRAYS-1:0]               llc_tag_wr_en;
  logic              [SUBARRAYS-1:0]               llc_plru_wr_en;
  row_idx_t          [SUBARRAYS-1:0]               llc_wr_row;
  llc_tag_codeword_t [SUBARRAYS-1:0][LLC_WAYS-1:0] llc_tag_wr_data;
  llc_way_vec_t      [SUBARRAYS-1:0]               llc_tag_wr_way_mask;
  llc_plru_t         [SUBARRAYS-1:0]               llc_plru_wr_data;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_llc_tags
    rwz_llc_tag_array u_llc_tag_array (
        .clk            (clk),
        .rd_en          (tag_rd_en[sub]),
        .rd_row         (tag_rd_row[sub]),
        .tag_rd_data    (llc_tag_rd_data[sub]),
        .plru_rd_data   (llc_plru_rd_data[sub]),
        .tag_wr_en      (llc_tag_wr_en[sub]),
        .plru_wr_en     (llc_plru_wr_en[sub]),
        .wr_row         (llc_wr_row[sub]),
        .tag_wr_data    (llc_tag_wr_data[sub]),
        .tag_wr_way_mask(llc_tag_wr_way_mask[sub]),
        .plru_wr_data   (llc_plru_wr_data[sub])
    );
  end

  // TRAFFIC LANE DECISION
  logic lookup_way_write_s3;
  logic lookup_plru_write_s3;
  logic lookup_policy_err_s3;
  logic need_victim_s3;
  trk_update_t lookup_s3;
  logic policy_err_valid_s3;
  err_class_e policy_err_cls_s3;
  logic request_s3;
  logic bypass_s3;
  logic park_for_bi_s3;
  trk_update_t update_s3;

  rwz_sf_lookup #(
      .BANK(BANK)
  ) u_lookup (
      .op_kind         (op_s3[TRAFFIC].kind),
      .op_entry        (op_s3[TRAFFIC].entry),
      .op_core         (op_s3[TRAFFIC].core),
      .op_opcode       (op_s3[TRAFFIC].req_opcode),
      .op_line         (op_s3[TRAFFIC].line),
      .op_domain_mask  (op_s3[TRAFFIC].domain_mask),
      .op_strict       (op_s3[TRAFFIC].strict),
      .entry           (merged_s3[TRAFFIC].entry),
      .sharers         (merged_s3[TRAFFIC].sharers),
      .plru            (merged_s3[TRAFFIC].plru),
      .free_found      (victim_free_s3[TRAFFIC]),
      .alloc_way       (victim_way_s3[TRAFFIC]),
      .alloc_hot       (victim_hot_s3[TRAFFIC]),
      .way_write       (lookup_way_write_s3),
      .way             (way_s3[TRAFFIC]),
      .way_hot         (way_hot_s3[TRAFFIC]),
      .way_entry       (way_entry_s3[TRAFFIC]),
      .way_sharers     (way_sharers_s3[TRAFFIC]),
      .plru_write      (lookup_plru_write_s3),
      .plru_next       (plru_next_s3[TRAFFIC]),
      .need_victim     (need_victim_s3),
      .update          (lookup_s3),
      .policy_err_valid(lookup_policy_err_s3),
      .policy_err_cls  (policy_err_cls_s3)
  );

  // PARK
  assign request_s3 = (op_s3[TRAFFIC].kind == OP_REQ);
  assign bypass_s3 = (op_s3[TRAFFIC].kind == OP_BYP);
  assign park_s3[TRAFFIC] = ((request_s3 || bypass_s3) && trk_pipe_hazard_s3) ||
                            (request_s3 && need_victim_s3 && !trk_pipe_bi_avail_s3);
  assign park_for_bi_s3 = request_s3 && !trk_pipe_hazard_s3 && need_victim_s3 &&
                          !trk_pipe_bi_avail_s3;

  // A bypass piece passes the CAM only. It leaves the filter and pLRU alone, and a read piece
  // reads memory like a clean miss.
  assign way_write_s3[TRAFFIC] = lookup_way_write_s3 && !bypass_s3;
  assign plru_write_s3[TRAFFIC] = lookup_plru_write_s3 && !bypass_s3;
  assign policy_err_valid_s3 = lookup_policy_err_s3 && !bypass_s3;

  always_comb begin
    if (bypass_s3) begin
      update_s3             = '0;
      update_s3.kind        = OP_BYP;
      update_s3.entry       = op_s3[TRAFFIC].entry;
      update_s3.line        = op_s3[TRAFFIC].line;
      update_s3.mem_read_s3 = !op_s3[TRAFFIC].byp_write;
    end else begin
      update_s3 = lookup_s3;
    end
    update_s3.park        = park_s3[TRAFFIC];
    update_s3.park_for_bi = park_for_bi_s3;
    update_s3.mem_read_s3 = update_s3.mem_read_s3 && !park_s3[TRAFFIC];
    update_s3.bi_valid    = update_s3.bi_valid && !park_s3[TRAFFIC];
  end


  // SECOND LANE DECISION
  trk_update_t update2_s3;
  logic revisit_s3;

  // The scope is stable during a sweep and a pass needs three cycles to reach S3, so a registered
  // copy is current for every pass and keeps the input off the S3 path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_q <= '0;
    end else begin
      scope_q <= swp_pipe_scope;
    end
  end

  rwz_sf_second_lookup #(
      .BANK(BANK)
  ) u_second_lookup (
      .op_kind     (op_s3[SECOND].kind),
      .op_core     (op_s3[SECOND].core),
      .op_line     (op_s3[SECOND].line),
      .scope       (scope_q),
      .swp_bi_avail(trk_pipe_swp_bi_avail_s3),
      .entry       (merged_s3[SECOND].entry),
      .sharers     (merged_s3[SECOND].sharers),
      .way_write   (way_write_s3[SECOND]),
      .way         (way_s3[SECOND]),
      .way_hot     (way_hot_s3[SECOND]),
      .way_entry   (way_entry_s3[SECOND]),
      .way_sharers (way_sharers_s3[SECOND]),
      .update      (update2_s3),
      .revisit     (revisit_s3)
  );

  // releases and sweeps leave pLRU alone and never park
  assign plru_write_s3[SECOND] = 1'b0;
  assign plru_next_s3[SECOND]  = merged_s3[SECOND].plru;
  assign park_s3[SECOND]       = 1'b0;

  // LLC DECISION
  llc_cls_e       [LANES-1:0]                      llc_cls_s3;
  logic           [LANES-1:0]                      llc_stand_s3;
  logic           [LANES-1:0]                      llc_bi_valid_s3;
  tag_t           [LANES-1:0]                      llc_bi_tag_s3;
  trk_idx_t       [LANES-1:0]                      llc_bi_entry_s3;
  llc_way_vec_t   [LANES-1:0]                      llc_pinned_s3;
  logic           [LANES-1:0]                      llc_active_s3;
  logic           [LANES-1:0]                      llc_read_hit_s3;
  llc_update_t    [LANES-1:0]                      llc_update_s3;
  llc_way_vec_t   [LANES-1:0]                      llc_pin_ways_s3;
  llc_way_vec_t   [LANES-1:0]                      llc_pin_ways_s4_q;
  llc_count_t     [LANES-1:0]                      llc_count_s3;
  logic           [LANES-1:0]                      llc_revisit_s3;
  logic           [LANES-1:0]                      llc_hold_valid_s3;
  llc_data_hold_t [LANES-1:0]                      llc_hold_s3;
  logic           [LANES-1:0]                      llc_bi_hold_valid_s3;
  llc_data_hold_t [LANES-1:0]                      llc_bi_hold_s3;
  logic           [LANES-1:0][LLC_POOL_OP_MAX-1:0] llc_push_valid_s3;
  llc_data_op_t   [LANES-1:0][LLC_POOL_OP_MAX-1:0] llc_push_s3;
  trk_update_t    [LANES-1:0]                      lane_update_s4;

  function automatic llc_cls_e release_cls(rel_opcode_e opcode);
    return (opcode == REL_WRITE_BACK) ? LLC_CLS_WRITEBACK : LLC_CLS_EVICT;
  endfunction

  always_comb begin
    case (op_s3[TRAFFIC].kind)
      OP_REQ: begin
        if (update_s3.rsp_opcode == RSP_COMP_E) begin
          llc_cls_s3[TRAFFIC] = LLC_CLS_COMP;
        end else if (update_s3.owner_snooped) begin
          llc_cls_s3[TRAFFIC] = LLC_CLS_OWNER;
        end else begin
          llc_cls_s3[TRAFFIC] = LLC_CLS_READ;
        end
      end
      OP_BYP: llc_cls_s3[TRAFFIC] = op_s3[TRAFFIC].byp_write ? LLC_CLS_BYP_WRITE : LLC_CLS_BYP_READ;
      OP_REL: llc_cls_s3[TRAFFIC] = release_cls(op_s3[TRAFFIC].rel_opcode);
      default: llc_cls_s3[TRAFFIC] = LLC_CLS_NONE;
    endcase
    case (op_s3[SECOND].kind)
      OP_REL:  llc_cls_s3[SECOND] = release_cls(op_s3[SECOND].rel_opcode);
      OP_SWP:  llc_cls_s3[SECOND] = scope_q.llc ? LLC_CLS_MAINT : LLC_CLS_NONE;
      default: llc_cls_s3[SECOND] = LLC_CLS_NONE;
    endcase
  end

  // WRITEBACK SLOT USE
  // The memory master offers a lane the other lane's slot only while the other lane's op cannot take
  // one. The flag comes from the op's registered kind, ahead of the class, and covers every class that
  // takes a slot: a request read, a WriteBack and a maintenance pass.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_wb_may_take
    assign pipe_mem_wb_may_take_s3[lane] = valid_s3[lane] && ((op_s3[lane].kind == OP_REQ) ||
        ((op_s3[lane].kind == OP_REL) && (op_s3[lane].rel_opcode == REL_WRITE_BACK)) ||
        ((op_s3[lane].kind == OP_SWP) && scope_q.llc));
  end

  // LLC WAYS OF THE BI
  // The BI's line is the line of one filter way, the victim or the swept way. Every filter way is
  // compared with the LLC ways beside the filter decision, and the BI's one-hot way then picks its
  // row, so no tag compare follows the victim choice.
  llc_way_vec_t [LANES-1:0][NUM_WAYS-1:0] llc_twin_s3;
  llc_way_vec_t [LANES-1:0]               llc_bi_ways_s3;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      llc_bi_ways_s3[lane] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        for (int v = 0; v < LLC_WAYS; v++) begin
          llc_twin_s3[lane][w][v] = merged_s3[lane].llc_entry[v].valid &&
                                    (merged_s3[lane].llc_entry[v].tag == merged_s3[lane].entry[w].tag);
        end
        if (way_hot_s3[lane][w]) begin
          llc_bi_ways_s3[lane] = llc_bi_ways_s3[lane] | llc_twin_s3[lane][w];
        end
      end
    end
  end

  assign llc_bi_valid_s3[TRAFFIC] = update_s3.bi_valid;
  assign llc_bi_valid_s3[SECOND] = update2_s3.bi_valid;
  assign llc_bi_tag_s3[TRAFFIC] = update_s3.bi_line[LINE_ADDR_W-1:LINE_TAG_LSB];
  assign llc_bi_tag_s3[SECOND] = update2_s3.bi_line[LINE_ADDR_W-1:LINE_TAG_LSB];
  // A BI's entry is known only at its birth in S4, so its place goes to the data unit from S4.
  assign llc_bi_entry_s3 = '0;

  // The tracker's answers hold every S4 update of earlier cycles. The op directly ahead on the
  // sub-array is in S4 now, so its pins, its activation and the BI that it makes are added here.
  // Whether it stood on the same set was found in S2, for the merge.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      llc_pinned_s3[lane] = (lane == TRAFFIC) ? trk_pipe_llc_pinned_s3 : trk_pipe_llc_pinned2_s3;
      llc_active_s3[lane] = (lane == TRAFFIC) ? trk_pipe_llc_active_s3 : trk_pipe_llc_active2_s3;
      for (int ahead = 0; ahead < LANES; ahead++) begin
        if (ahead_s3[lane][ahead]) begin
          llc_pinned_s3[lane] = llc_pinned_s3[lane] | llc_pin_ways_s4_q[ahead];
          if (((op_s4[ahead].kind == OP_REQ) || (op_s4[ahead].kind == OP_BYP)) &&
              (op_s4[ahead].line == op_s3[lane].line)) begin
            llc_active_s3[lane] = 1'b1;
          end
          if (lane_update_s4[ahead].bi_valid &&
              (lane_update_s4[ahead].bi_line == op_s3[lane].line)) begin
            llc_active_s3[lane] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_llc
    assign llc_stand_s3[lane] = valid_s3[lane] && !park_s3[lane];

    // a way filled or written with the op's own line
    assign llc_alloc_hot_s3[lane] = (llc_update_s3[lane].fill ||
        (llc_update_s3[lane].rel_keep && !llc_update_s3[lane].hit)) ?
        llc_way_vec_t'(1 << llc_update_s3[lane].way) : '0;

    // Only the traffic lane makes a BI beside an allocation. The second lane's BIs come from
    // sweep passes, which allocate nothing.
    rwz_llc_decide #(
        .BANK         (BANK),
        .BI_WITH_ALLOC(lane == TRAFFIC)
    ) u_decide (
        .valid        (llc_stand_s3[lane]),
        .cls          (llc_cls_s3[lane]),
        .op_entry     (op_s3[lane].entry),
        .op_line      (op_s3[lane].line),
        .op_slot      (op_s3[lane].slot),
        .clean_only   (scope_q.clean_only),
        .bi_valid     (llc_bi_valid_s3[lane]),
        .bi_tag       (llc_bi_tag_s3[lane]),
        .bi_ways      (llc_bi_ways_s3[lane]),
        .bi_entry     (llc_bi_entry_s3[lane]),
        .hit_vec      (llc_hit_vec_s3[lane]),
        .in_range     (llc_range_vec_s3[lane]),
        .entry        (merged_s3[lane].llc_entry),
        .plru         (merged_s3[lane].llc_plru),
        .pinned       (llc_pinned_s3[lane]),
        .line_active  (llc_active_s3[lane]),
        .alloc_dis    (reg_pipe_llc_alloc_dis),
        .wb_free      (mem_pipe_wb_free[lane]),
        .wb_slot      (mem_pipe_wb_slot[lane]),
        .way_entry    (llc_entry_next_s3[lane]),
        .plru_next    (llc_plru_next_s3[lane]),
        .read_hit     (llc_read_hit_s3[lane]),
        .update       (llc_update_s3[lane]),
        .pin_ways     (llc_pin_ways_s3[lane]),
        .count        (llc_count_s3[lane]),
        .revisit      (llc_revisit_s3[lane]),
        .wb_take_valid(pipe_mem_wb_take_valid_s3[lane]),
        .wb_take      (pipe_mem_wb_take_s3[lane]),
        .wb_join_valid(pipe_mem_wb_join_valid_s3[lane]),
        .wb_join      (pipe_mem_wb_join_s3[lane]),
        .hold_valid   (llc_hold_valid_s3[lane]),
        .hold         (llc_hold_s3[lane]),
        .bi_hold_valid(llc_bi_hold_valid_s3[lane]),
        .bi_hold      (llc_bi_hold_s3[lane]),
        .push_valid   (llc_push_valid_s3[lane]),
        .push         (llc_push_s3[lane])
    );
  end

  // OUTCOMES WITH THE SLICE
  // A request read that hits leaves no memory read. A bypass read that hits still goes to the
  // memory master, flagged, which routes the line from the slice to the bypass unit.
  trk_update_t outcome_s3;
  trk_update_t outcome2_s3;

  always_comb begin
    outcome_s3     = update_s3;
    outcome_s3.llc = llc_update_s3[TRAFFIC];
    if (request_s3 && llc_read_hit_s3[TRAFFIC]) begin
      outcome_s3.mem_read_s3 = 1'b0;
    end
    outcome2_s3     = update2_s3;
    outcome2_s3.llc = llc_update_s3[SECOND];
  end

  assign pipe_mem_rd_valid_s3 = valid_s3[TRAFFIC] && (request_s3 || bypass_s3) &&
                                outcome_s3.mem_read_s3;
  assign pipe_mem_rd_s3.entry = op_s3[TRAFFIC].entry;
  assign pipe_mem_rd_s3.byp = bypass_s3;
  assign pipe_mem_rd_s3.piece = op_s3[TRAFFIC].piece;
  assign pipe_mem_rd_s3.line = op_s3[TRAFFIC].line;
  assign pipe_mem_rd_s3.llc_hit = bypass_s3 && llc_read_hit_s3[TRAFFIC];

  // ENTRY PLACES
  // The second lane carries no request, so it places only sweep BIs.
  assign pipe_llc_hold_valid_s3[0] = llc_hold_valid_s3[TRAFFIC];
  assign pipe_llc_hold_s3[0] = llc_hold_s3[TRAFFIC];
  // BI places are registered into S4, where the tracker names the entry that the BI takes. Their
  // later ops join only after the BI's snoops end, so the cycle's delay costs nothing.
  logic           [LANES-1:0] llc_bi_hold_valid_s4_q;
  llc_data_hold_t [LANES-1:0] llc_bi_hold_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llc_bi_hold_valid_s4_q <= '0;
    end else begin
      llc_bi_hold_valid_s4_q <= llc_bi_hold_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (llc_bi_hold_valid_s3[lane]) begin
        llc_bi_hold_s4_q[lane] <= llc_bi_hold_s3[lane];
      end
    end
  end

  assign pipe_llc_hold_valid_s3[1] = llc_bi_hold_valid_s4_q[TRAFFIC];
  assign pipe_llc_hold_valid_s3[2] = llc_bi_hold_valid_s4_q[SECOND];

  always_comb begin
    pipe_llc_hold_s3[1] = llc_bi_hold_s4_q[TRAFFIC];
    pipe_llc_hold_s3[1].entry = trk_pipe_bi_entry_s4;
    pipe_llc_hold_s3[2] = llc_bi_hold_s4_q[SECOND];
    pipe_llc_hold_s3[2].entry = trk_pipe_swp_bi_entry_s4;
  end

  // S4 DATA OPS AND COUNTS
  logic          [LANES-1:0][LLC_POOL_OP_MAX-1:0] llc_push_valid_s4_q;
  llc_data_op_t  [LANES-1:0][LLC_POOL_OP_MAX-1:0] llc_push_s4_q;
  llc_count_t    [LANES-1:0]                      llc_count_s4_q;
  llc_pool_cnt_t [LANES-1:0]                      pool_s1_q;
  llc_pool_cnt_t [LANES-1:0]                      pool_s2_q;
  llc_pool_cnt_t [LANES-1:0]                      pool_s3_q;
  llc_pool_cnt_t [LANES-1:0]                      pool_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llc_push_valid_s4_q <= '0;
      llc_count_s4_q      <= '0;
      pool_s1_q           <= '0;
      pool_s2_q           <= '0;
      pool_s3_q           <= '0;
      pool_s4_q           <= '0;
    end else begin
      llc_push_valid_s4_q <= llc_push_valid_s3;
      llc_count_s4_q      <= llc_count_s3;
      pool_s1_q           <= lane_pool_a;
      pool_s2_q           <= pool_s1_q;
      pool_s3_q           <= pool_s2_q;
      pool_s4_q           <= pool_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (valid_s3[lane]) begin
        llc_push_s4_q[lane]     <= llc_push_s3[lane];
        llc_pin_ways_s4_q[lane] <= llc_pin_ways_s3[lane];
      end
    end
  end

  // Each sub-array has at most one op in S4, so its pushes and give-back come from that op's lane.
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      pipe_llc_pool_give_s4[sub]  = '0;
      pipe_llc_push_valid_s4[sub] = '0;
      pipe_llc_push_s4[sub]       = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (valid_s4[lane] && (op_s4[lane].line[LINE_SET_LSB] == 1'(sub))) begin
          pipe_llc_pool_give_s4[sub]  = pool_s4_q[lane];
          pipe_llc_push_valid_s4[sub] = llc_push_valid_s4_q[lane];
          pipe_llc_push_s4[sub]       = llc_push_s4_q[lane];
        end
      end
    end
  end

  assign pipe_reg_llc_count_s4 = llc_count_s4_q;

  // S4 OUTCOME REGISTERS
  trk_update_t update_s4_q;
  trk_update_t update2_s4_q;
  logic policy_err_s4_q;
  err_class_e policy_err_cls_s4_q;
  logic revisit_s4_q;

  always_ff @(posedge clk) begin
    if (valid_s3[TRAFFIC]) begin
      update_s4_q         <= outcome_s3;
      policy_err_s4_q     <= policy_err_valid_s3;
      policy_err_cls_s4_q <= policy_err_cls_s3;
    end
  end

  assign lane_update_s4[TRAFFIC] = update_s4_q;
  assign lane_update_s4[SECOND]  = update2_s4_q;

  always_ff @(posedge clk) begin
    if (valid_s3[SECOND]) begin
      update2_s4_q <= outcome2_s3;
      revisit_s4_q <= scope_q.llc ? llc_revisit_s3[SECOND] : revisit_s3;
    end
  end

  // ECC INJECTION
  // The flip goes into the RAM write only. Forwarded copies stay clean, so the ops right behind
  // see the intended entry and the error shows at the next read of the RAM. ARM and the mask are
  // used as the register holds them, and the register clears ARM on the done pulse.
  logic inj_apply_s4;

  assign inj_apply_s4 = reg_pipe_inj_arm && write_s4[TRAFFIC].valid && (op_s4[TRAFFIC].kind == OP_REQ);
  assign pipe_reg_inj_done = inj_apply_s4;

  // CHECK BITS
  sf_codeword_t [SUBARRAYS-1:0][NUM_WAYS-1:0] codeword_s4;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_encode
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      logic [SF_ECC_W-1:0] check;

      rwz_secded_enc #(
          .DATA_W   (SF_ENTRY_W),
          .HAMMING_W(SF_ECC_W - 1)
      ) u_enc (
          .data (fwd_s4[sub].state.entry[w]),
          .check(check)
      );

      assign codeword_s4[sub][w] = {check, fwd_s4[sub].state.entry[w]};
    end
  end

  // INIT ROWS
  // A row is written the cycle after the walker offers it, which keeps the walker's flops off the
  // macros' mask pins. The first op still reads a cycle after the last row is written.
  logic init_wr_q;
  row_idx_t init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_wr_q <= 1'b0;
    end else begin
      init_wr_q <= swp_pipe_init_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (swp_pipe_init_valid) begin
      init_row_q <= swp_pipe_init_row;
    end
  end

  // The pLRU slot of the next write is decoded here, so each mask pin group hangs off one flop.
  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      for (int slot = 0; slot < PLRU_SETS_PER_WORD; slot++) begin
        if (swp_pipe_init_valid) begin
          plru_wr_slots_q[sub][slot] <= swp_pipe_init_row[0+:PLRU_SLOT_W] == PLRU_SLOT_W'(slot);
        end else begin
          plru_wr_slots_q[sub][slot] <= wr_set_s3[sub][1+:PLRU_SLOT_W] == PLRU_SLOT_W'(slot);
        end
      end
    end
  end

  // WRITE PORTS
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (init_wr_q) begin
        tag_wr_en[sub]       = 1'b1;
        tag_wr_row[sub]      = init_row_q;
        tag_wr_data[sub]     = '0;
        tag_wr_way_mask[sub] = '1;
        plru_wr_en[sub]      = 1'b1;
        plru_wr_row[sub]     = init_row_q;
        plru_wr_data[sub]    = '0;
      end else begin
        tag_wr_en[sub]       = fwd_s4[sub].valid && (wr_mask_s4[sub_write_lane[sub]] != '0);
        tag_wr_row[sub]      = wr_set_s4_q[sub][SET_W-1:1];
        tag_wr_data[sub]     = codeword_s4[sub];
        tag_wr_way_mask[sub] = wr_mask_s4[sub_write_lane[sub]];
        plru_wr_en[sub]      = plru_wr_s4_q[sub];
        plru_wr_row[sub]     = wr_set_s4_q[sub][SET_W-1:1];
        plru_wr_data[sub]    = fwd_s4[sub].state.plru;
        if (inj_apply_s4 && (sub_write_lane[sub] == 1'(TRAFFIC)) &&
            (write_s4[TRAFFIC].set[0] == 1'(sub))) begin
          tag_wr_data[sub][way_s4[TRAFFIC]] = codeword_s4[sub][way_s4[TRAFFIC]] ^ reg_pipe_inj_mask;
        end
      end
    end
  end

  // LLC TAG INJECTION
  // As in the filter, the flip reaches the RAM write alone. Of two lanes allocating together the
  // traffic lane takes it.
  logic [LANES-1:0] llc_alloc_valid_s4;
  logic llc_inj_lane_s4;
  llc_way_idx_t llc_inj_way_s4;
  logic llc_inj_apply_s4;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_llc_alloc
    assign llc_alloc_valid_s4[lane] = write_s4[lane].valid && (llc_alloc_s4[lane] != '0);
  end

  assign llc_inj_lane_s4  = !llc_alloc_valid_s4[TRAFFIC];
  assign llc_inj_apply_s4 = reg_pipe_llc_inj_arm && (llc_alloc_valid_s4 != '0);

  always_comb begin
    llc_inj_way_s4 = '0;
    for (int w = LLC_WAYS - 1; w >= 0; w--) begin
      if (llc_alloc_s4[llc_inj_lane_s4][w]) begin
        llc_inj_way_s4 = LLC_WAY_W'(w);
      end
    end
  end

  assign pipe_reg_llc_inj_done = llc_inj_apply_s4;

  // LLC CHECK BITS
  llc_tag_codeword_t [SUBARRAYS-1:0][LLC_WAYS-1:0] llc_codeword_s4;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_llc_encode
    for (genvar w = 0; w < LLC_WAYS; w++) begin : g_way
      logic [LLC_TAG_ECC_W-1:0] check;

      rwz_secded_enc #(
          .DATA_W   (LLC_ENTRY_W),
          .HAMMING_W(LLC_TAG_HAMMING_W)
      ) u_enc (
          .data (fwd_s4[sub].state.llc_entry[w]),
          .check(check)
      );

      assign llc_codeword_s4[sub][w] = {check, fwd_s4[sub].state.llc_entry[w]};
    end
  end

  // LLC WRITE PORTS
  // Init rows are written in the cycles of the filter's, every way invalid.
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (init_wr_q) begin
        llc_tag_wr_en[sub]       = 1'b1;
        llc_plru_wr_en[sub]      = 1'b1;
        llc_wr_row[sub]          = init_row_q;
        llc_tag_wr_data[sub]     = '0;
        llc_tag_wr_way_mask[sub] = '1;
        llc_plru_wr_data[sub]    = '0;
      end else begin
        llc_tag_wr_en[sub]       = fwd_s4[sub].valid && (llc_wr_mask_s4[sub_write_lane[sub]] != '0);
        llc_plru_wr_en[sub]      = fwd_s4[sub].valid && llc_plru_write_s4[sub_write_lane[sub]];
        llc_wr_row[sub]          = wr_set_s4_q[sub][SET_W-1:1];
        llc_tag_wr_data[sub]     = llc_codeword_s4[sub];
        llc_tag_wr_way_mask[sub] = llc_wr_mask_s4[sub_write_lane[sub]];
        llc_plru_wr_data[sub]    = fwd_s4[sub].state.llc_plru;
        if (llc_inj_apply_s4 && (sub_write_lane[sub] == llc_inj_lane_s4) &&
            (write_s4[llc_inj_lane_s4].set[0] == 1'(sub))) begin
          llc_tag_wr_data[sub][llc_inj_way_s4] = llc_codeword_s4[sub][llc_inj_way_s4] ^ reg_pipe_llc_inj_mask;
        end
      end
    end
  end

  // LLC TAG ERRORS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_llc_err
    for (genvar kind = 0; kind < ECC_ERR_KINDS; kind++) begin : g_kind
      assign pipe_llc_err_valid[lane*ECC_ERR_KINDS+kind] = llc_ecc_valid_s4[lane][kind];
      assign pipe_llc_err[lane*ECC_ERR_KINDS+kind]       = llc_ecc_s4[lane][kind];
    end
  end

  // TRACKER UPDATES, RELCOMP AND SWEEP REPORT
  assign pipe_trk_update_valid_s4  = valid_s4[TRAFFIC];
  assign pipe_trk_update_s4        = update_s4_q;
  assign pipe_trk_update2_valid_s4 = valid_s4[SECOND];
  assign pipe_trk_update2_s4       = update2_s4_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_relcomp
    assign pipe_rtr_relcomp_valid_s4[lane] = valid_s4[lane] && (op_s4[lane].kind == OP_REL);
    assign pipe_rtr_relcomp_s4[lane].core  = op_s4[lane].core;
    assign pipe_rtr_relcomp_s4[lane].id    = rel_id_t'(op_s4[lane].id);
  end

  assign pipe_swp_done_valid_s4   = valid_s4[SECOND] && (op_s4[SECOND].kind == OP_SWP);
  assign pipe_swp_done_s4.set     = op_s4[SECOND].line[LINE_TAG_LSB-1:LINE_SET_LSB];
  assign pipe_swp_done_s4.revisit = revisit_s4_q;

  // TAG ERRORS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_tag_err
    for (genvar kind = 0; kind < ECC_ERR_KINDS; kind++) begin : g_kind
      assign pipe_err_valid[lane*ECC_ERR_KINDS+kind] = ecc_valid_s4[lane][kind];
      assign pipe_err[lane*ECC_ERR_KINDS+kind]       = ecc_s4[lane][kind];
    end
  end

  // POLICY ERROR
  // Only a lookup that did not park reports, so a replayed request is counted once.
  assign pipe_err_valid[ERR_POLICY]    = valid_s4[TRAFFIC] && !park_s4[TRAFFIC] && policy_err_s4_q;
  assign pipe_err[ERR_POLICY].cls      = policy_err_cls_s4_q;
  assign pipe_err[ERR_POLICY].count    = ERR_COUNT_W'(1);
  assign pipe_err[ERR_POLICY].bank     = BANK;
  assign pipe_err[ERR_POLICY].line     = op_s4[TRAFFIC].line;
  assign pipe_err[ERR_POLICY].core     = op_s4[TRAFFIC].core;
  assign pipe_err[ERR_POLICY].way      = '0;
  assign pipe_err[ERR_POLICY].syndrome = '0;

endmodule
