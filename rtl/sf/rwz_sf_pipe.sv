// Snoop-filter pipeline of one bank: stage A select, tag and pLRU arrays, lookup and eager update.
module rwz_sf_pipe
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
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

    // OUTCOME
    output logic         pipe_trk_update_valid_s4,
    output trk_update_t  pipe_trk_update_s4,
    output logic         pipe_mem_rd_valid_s3,
    output mem_rd_req_t  pipe_mem_rd_s3,
    output logic         pipe_rtr_relcomp_valid_s4,
    output rtr_relcomp_t pipe_rtr_relcomp_s4,

    // INIT WALK
    input logic     swp_pipe_init_valid,
    input row_idx_t swp_pipe_init_row,

    // ERRORS
    output logic       pipe_ecc_err_valid,
    output err_event_t pipe_ecc_err,
    output logic       pipe_policy_err_valid,
    output err_event_t pipe_policy_err
);

  typedef logic [SHARER_CNT_W-1:0] sharer_cnt_t;

  // latest contents of one set, as read, corrected and forwarded
  typedef struct packed {
    sf_codeword_t [NUM_WAYS-1:0] codeword;
    sharer_cnt_t [NUM_WAYS-1:0]  sharers;
    plru_t                       plru;
  } set_state_t;

  typedef struct packed {
    logic                valid;
    err_class_e          cls;
    way_idx_t            way;
    tag_t                tag;
    logic [SF_ECC_W-1:0] syndrome;
  } ecc_note_t;

  // an older write to a set, visible to younger reads
  typedef struct packed {
    logic       valid;  // made by an op that did not park
    set_idx_t   set;
    set_state_t state;
  } set_write_t;

  localparam int unsigned FWD_SOURCES = 2;  // S4 now, S4 in the previous cycle
  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS_PER_SUBARRAY - 1);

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
  localparam logic [1:0] REL_RUN_MAX = 2'd2;

  logic rel_take_a;
  logic replay_take_a;
  logic req_take_a;
  logic valid_a;
  sf_op_t op_a;
  core_idx_t core_a;

  logic [1:0] rel_run_q;
  logic rel_yield_a;
  logic rel_blocks_a;

  // Releases go first, but after two in a row a waiting replay or request gets the next slot, so
  // that a core flushing its cache cannot hold back every other core's lookups.
  assign rel_yield_a = (rel_run_q == REL_RUN_MAX) &&
                       (trk_pipe_replay_valid || (ing_pipe_req_valid && trk_pipe_credit));
  assign rel_blocks_a = ing_pipe_rel_valid && !rel_yield_a;

  assign pipe_ing_rel_ready = init_done_q && !rel_yield_a;
  assign pipe_trk_replay_ready = init_done_q && !rel_blocks_a;
  assign pipe_ing_req_ready    = init_done_q && !rel_blocks_a && !trk_pipe_replay_valid &&
                                 trk_pipe_credit;

  assign rel_take_a = ing_pipe_rel_valid && pipe_ing_rel_ready;
  assign replay_take_a = trk_pipe_replay_valid && pipe_trk_replay_ready;
  assign req_take_a = ing_pipe_req_valid && pipe_ing_req_ready;
  assign valid_a = rel_take_a || replay_take_a || req_take_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_run_q <= '0;
    end else if (rel_take_a) begin
      rel_run_q <= (rel_run_q == REL_RUN_MAX) ? REL_RUN_MAX : rel_run_q + 1'b1;
    end else begin
      rel_run_q <= '0;
    end
  end

  assign core_a = rel_take_a ? ing_pipe_rel.core :
                  replay_take_a ? trk_pipe_replay.core : ing_pipe_req.core;

  always_comb begin
    op_a             = '0;
    op_a.core        = core_a;
    op_a.domain_mask = dec_pipe_core_dmask[core_a];
    op_a.strict      = dec_pipe_strict;
    if (rel_take_a) begin
      op_a.kind       = OP_REL;
      op_a.rel_opcode = ing_pipe_rel.opcode;
      op_a.id         = req_id_t'(ing_pipe_rel.id);
      op_a.line       = ing_pipe_rel.line;
    end else if (replay_take_a) begin
      op_a.kind       = OP_REQ;
      op_a.replay     = 1'b1;
      op_a.entry      = trk_pipe_replay.entry;
      op_a.req_opcode = trk_pipe_replay.opcode;
      op_a.id         = trk_pipe_replay.id;
      op_a.line       = trk_pipe_replay.line;
    end else begin
      op_a.kind       = OP_REQ;
      op_a.entry      = trk_pipe_alloc_entry;
      op_a.req_opcode = ing_pipe_req.opcode;
      op_a.id         = ing_pipe_req.id;
      op_a.line       = ing_pipe_req.line;
    end
  end

  // ADMISSION
  assign pipe_trk_alloc_valid  = req_take_a;
  assign pipe_trk_alloc.entry  = trk_pipe_alloc_entry;
  assign pipe_trk_alloc.core   = ing_pipe_req.core;
  assign pipe_trk_alloc.opcode = ing_pipe_req.opcode;
  assign pipe_trk_alloc.id     = ing_pipe_req.id;
  assign pipe_trk_alloc.line   = ing_pipe_req.line;

  // STAGE S1
  logic valid_s1_q;
  sf_op_t op_s1_q;
  set_idx_t set_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= valid_a;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a) begin
      op_s1_q <= op_a;
    end
  end

  assign set_s1 = op_s1_q.line[LINE_TAG_LSB-1:LINE_SET_LSB];

  assign pipe_trk_search_valid_s1 = valid_s1_q;
  assign pipe_trk_search_s1.kind = op_s1_q.kind;
  assign pipe_trk_search_s1.entry = op_s1_q.entry;
  assign pipe_trk_search_s1.line = op_s1_q.line;

  // ARRAYS
  logic         [SUBARRAYS-1:0]               tag_rd_en;
  row_idx_t     [SUBARRAYS-1:0]               tag_rd_row;
  sf_codeword_t [SUBARRAYS-1:0][NUM_WAYS-1:0] tag_rd_data;
  logic         [SUBARRAYS-1:0]               tag_wr_en;
  row_idx_t     [SUBARRAYS-1:0]               tag_wr_row;
  sf_codeword_t [SUBARRAYS-1:0][NUM_WAYS-1:0] tag_wr_data;
  way_vec_t     [SUBARRAYS-1:0]               tag_wr_way_mask;
  logic         [SUBARRAYS-1:0]               plru_rd_en;
  plru_t        [SUBARRAYS-1:0]               plru_rd_data;
  logic         [SUBARRAYS-1:0]               plru_wr_en;
  row_idx_t     [SUBARRAYS-1:0]               plru_wr_row;
  plru_t        [SUBARRAYS-1:0]               plru_wr_data;

  // the traffic lane reads only the sub-array of its set
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      tag_rd_en[sub]  = valid_s1_q && (set_s1[0] == 1'(sub));
      tag_rd_row[sub] = set_s1[SET_W-1:1];
    end
  end

  assign plru_rd_en = tag_rd_en;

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
      .clk    (clk),
      .rd_en  (plru_rd_en),
      .rd_row (tag_rd_row),
      .rd_plru(plru_rd_data),
      .wr_en  (plru_wr_en),
      .wr_row (plru_wr_row),
      .wr_plru(plru_wr_data)
  );

  // STAGE S2
  logic valid_s2_q;
  sf_op_t op_s2_q;
  set_idx_t set_s2;
  sf_codeword_t [NUM_WAYS-1:0] fixed_s2;
  way_vec_t corrected_s2;
  way_vec_t uncorrectable_s2;
  logic [NUM_WAYS-1:0][SF_ECC_W-1:0] syndrome_s2;
  sf_codeword_t [NUM_WAYS-1:0] clean_s2;
  sharer_cnt_t [NUM_WAYS-1:0] ram_sharers_s2;
  set_state_t ram_state_s2;
  set_state_t state_s2;
  set_write_t [FWD_SOURCES-1:0] fwd_src;
  logic forwarded_s2;
  way_vec_t scrub_s2;
  ecc_note_t ecc_s2;
  way_idx_t ecc_way_s2;
  logic merge_next_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      op_s2_q <= op_s1_q;
    end
  end

  assign set_s2 = op_s2_q.line[LINE_TAG_LSB-1:LINE_SET_LSB];

  // check and correct every way
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way_s2
    core_vec_t fixed_presence;

    rwz_sf_secded_dec #(
        .DATA_W(SF_ENTRY_W)
    ) u_dec (
        .codeword_in  (tag_rd_data[set_s2[0]][w]),
        .codeword_out (fixed_s2[w]),
        .corrected    (corrected_s2[w]),
        .uncorrectable(uncorrectable_s2[w]),
        .syndrome     (syndrome_s2[w])
    );

    // an uncorrectable way reads as invalid and is written back that way
    assign clean_s2[w] = uncorrectable_s2[w] ? '0 : fixed_s2[w];
    assign fixed_presence = clean_s2[w][NUM_CORES-1:0];  // low field of an entry

    rwz_sf_sharer_count u_count (
        .presence(fixed_presence),
        .sharers (ram_sharers_s2[w])
    );
  end

  assign ram_state_s2.codeword = clean_s2;
  assign ram_state_s2.sharers  = ram_sharers_s2;
  assign ram_state_s2.plru     = plru_rd_data[set_s2[0]];

  // The RAM misses the writes of the three ops ahead. The newest same-set write among the two that
  // have left S3 replaces the whole set, and S3 merges the third one.
  always_comb begin
    state_s2     = ram_state_s2;
    forwarded_s2 = 1'b0;
    for (int source = FWD_SOURCES - 1; source >= 0; source--) begin
      if (fwd_src[source].valid && (fwd_src[source].set == set_s2)) begin
        state_s2     = fwd_src[source].state;
        forwarded_s2 = 1'b1;
      end
    end
  end

  assign scrub_s2 = forwarded_s2 ? '0 : (corrected_s2 | uncorrectable_s2);

  // one error is logged per lookup, uncorrectable ahead of corrected, lowest way first
  always_comb begin
    ecc_way_s2 = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (uncorrectable_s2[w] || (!(|uncorrectable_s2) && corrected_s2[w])) begin
        ecc_way_s2 = WAY_W'(w);
      end
    end
  end

  always_comb begin
    ecc_s2.valid    = !forwarded_s2 && ((|corrected_s2) || (|uncorrectable_s2));
    ecc_s2.cls      = (|uncorrectable_s2) ? ERR_ECC_UNCORRECTED : ERR_ECC_CORRECTED;
    ecc_s2.way      = ecc_way_s2;
    ecc_s2.tag      = fixed_s2[ecc_way_s2][NUM_CORES+:TAG_W];
    ecc_s2.syndrome = syndrome_s2[ecc_way_s2];
  end

  // STAGE S3
  logic valid_s3_q;
  // The replay flag and release opcode of the op are not needed by the lookup.
  /* verilator lint_off UNUSEDSIGNAL */
  sf_op_t op_s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  set_state_t state_s3_q;
  way_vec_t scrub_s3_q;
  ecc_note_t ecc_s3_q;
  logic merge_s3_q;

  logic merge_s3;
  set_state_t merged_s3;
  way_vec_t scrub_s3;
  ecc_note_t ecc_s3;
  logic way_write_s3;
  way_idx_t way_s3;
  sf_codeword_t way_codeword_s3;
  sharer_cnt_t way_sharers_s3;
  logic plru_write_s3;
  plru_t plru_next_s3;
  logic need_victim_s3;
  trk_update_t lookup_s3;
  logic policy_err_valid_s3;
  err_class_e policy_err_cls_s3;
  logic request_s3;
  logic park_s3;
  logic park_for_bi_s3;
  set_state_t state_next_s3;
  way_vec_t wr_mask_s3;
  trk_update_t update_s3;

  // the op now in S3 moves to S4 with the S2 op behind it, so same-set is known a cycle early
  assign merge_next_s2 = valid_s3_q && (op_s3_q.line[LINE_TAG_LSB-1:LINE_SET_LSB] == set_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
      merge_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
      merge_s3_q <= valid_s2_q && merge_next_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      op_s3_q    <= op_s2_q;
      state_s3_q <= state_s2;
      scrub_s3_q <= scrub_s2;
      ecc_s3_q   <= ecc_s2;
    end
  end

  // MERGE OF THE OP AHEAD
  logic fwd_ok_s4;

  assign merge_s3  = merge_s3_q && fwd_ok_s4;
  assign merged_s3 = merge_s3 ? fwd_src[0].state : state_s3_q;
  assign scrub_s3  = merge_s3 ? '0 : scrub_s3_q;

  always_comb begin
    ecc_s3 = ecc_s3_q;
    if (merge_s3) begin
      ecc_s3.valid = 1'b0;
    end
  end

  rwz_sf_lookup #(
      .BANK(BANK)
  ) u_lookup (
      .op_kind         (op_s3_q.kind),
      .op_entry        (op_s3_q.entry),
      .op_core         (op_s3_q.core),
      .op_opcode       (op_s3_q.req_opcode),
      .op_line         (op_s3_q.line),
      .op_domain_mask  (op_s3_q.domain_mask),
      .op_strict       (op_s3_q.strict),
      .codeword        (merged_s3.codeword),
      .sharers         (merged_s3.sharers),
      .plru            (merged_s3.plru),
      .way_write       (way_write_s3),
      .way             (way_s3),
      .way_codeword    (way_codeword_s3),
      .way_sharers     (way_sharers_s3),
      .plru_write      (plru_write_s3),
      .plru_next       (plru_next_s3),
      .need_victim     (need_victim_s3),
      .update          (lookup_s3),
      .policy_err_valid(policy_err_valid_s3),
      .policy_err_cls  (policy_err_cls_s3)
  );

  // PARK
  assign request_s3 = (op_s3_q.kind == OP_REQ);
  assign park_s3 = request_s3 && (trk_pipe_hazard_s3 || (need_victim_s3 && !trk_pipe_bi_avail_s3));
  assign park_for_bi_s3 = request_s3 && !trk_pipe_hazard_s3 && need_victim_s3 &&
                          !trk_pipe_bi_avail_s3;

  always_comb begin
    update_s3             = lookup_s3;
    update_s3.park        = park_s3;
    update_s3.park_for_bi = park_for_bi_s3;
    update_s3.mem_read_s3 = lookup_s3.mem_read_s3 && !park_s3;
    update_s3.bi_valid    = lookup_s3.bi_valid && !park_s3;
  end

  assign pipe_mem_rd_valid_s3 = valid_s3_q && request_s3 && update_s3.mem_read_s3;
  assign pipe_mem_rd_s3.entry = op_s3_q.entry;
  assign pipe_mem_rd_s3.line  = op_s3_q.line;

  // NEW SET STATE
  always_comb begin
    state_next_s3 = merged_s3;
    wr_mask_s3    = scrub_s3;
    if (way_write_s3) begin
      state_next_s3.codeword[way_s3] = way_codeword_s3;
      state_next_s3.sharers[way_s3]  = way_sharers_s3;
      wr_mask_s3[way_s3]             = 1'b1;
    end
    if (plru_write_s3) begin
      state_next_s3.plru = plru_next_s3;
    end
  end

  // STAGE S4
  logic valid_s4_q;
  logic park_s4_q;
  line_addr_t line_s4_q;
  core_idx_t core_s4_q;
  logic release_s4_q;
  rel_id_t rel_id_s4_q;
  trk_update_t update_s4_q;
  set_state_t state_s4_q;
  way_vec_t wr_mask_s4_q;
  logic plru_write_s4_q;
  ecc_note_t ecc_s4_q;
  logic policy_err_s4_q;
  err_class_e policy_err_cls_s4_q;
  set_idx_t set_s4;
  logic tag_write_s4;
  logic plru_write_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
      park_s4_q  <= 1'b0;
    end else begin
      valid_s4_q <= valid_s3_q;
      park_s4_q  <= valid_s3_q && park_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      line_s4_q           <= op_s3_q.line;
      core_s4_q           <= op_s3_q.core;
      release_s4_q        <= (op_s3_q.kind == OP_REL);
      rel_id_s4_q         <= rel_id_t'(op_s3_q.id);
      update_s4_q         <= update_s3;
      state_s4_q          <= state_next_s3;
      wr_mask_s4_q        <= wr_mask_s3;
      plru_write_s4_q     <= plru_write_s3;
      ecc_s4_q            <= ecc_s3;
      policy_err_s4_q     <= policy_err_valid_s3;
      policy_err_cls_s4_q <= policy_err_cls_s3;
    end
  end

  assign set_s4        = line_s4_q[LINE_TAG_LSB-1:LINE_SET_LSB];
  assign fwd_ok_s4     = valid_s4_q && !park_s4_q;
  assign tag_write_s4  = fwd_ok_s4 && (wr_mask_s4_q != '0);
  assign plru_write_s4 = fwd_ok_s4 && plru_write_s4_q;

  // write ports, the init walk clears a row of both sub-arrays
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (swp_pipe_init_valid) begin
        tag_wr_en[sub]       = 1'b1;
        tag_wr_row[sub]      = swp_pipe_init_row;
        tag_wr_data[sub]     = '0;
        tag_wr_way_mask[sub] = '1;
        plru_wr_en[sub]      = 1'b1;
        plru_wr_row[sub]     = swp_pipe_init_row;
        plru_wr_data[sub]    = '0;
      end else begin
        tag_wr_en[sub]       = tag_write_s4 && (set_s4[0] == 1'(sub));
        tag_wr_row[sub]      = set_s4[SET_W-1:1];
        tag_wr_data[sub]     = state_s4_q.codeword;
        tag_wr_way_mask[sub] = wr_mask_s4_q;
        plru_wr_en[sub]      = plru_write_s4 && (set_s4[0] == 1'(sub));
        plru_wr_row[sub]     = set_s4[SET_W-1:1];
        plru_wr_data[sub]    = state_s4_q.plru;
      end
    end
  end

  // tracker update and RelComp
  assign pipe_trk_update_valid_s4  = valid_s4_q;
  assign pipe_trk_update_s4        = update_s4_q;
  assign pipe_rtr_relcomp_valid_s4 = valid_s4_q && release_s4_q;
  assign pipe_rtr_relcomp_s4.core  = core_s4_q;
  assign pipe_rtr_relcomp_s4.id    = rel_id_s4_q;

  // errors of ops that did not park
  assign pipe_ecc_err_valid        = fwd_ok_s4 && ecc_s4_q.valid;
  assign pipe_ecc_err.cls          = ecc_s4_q.cls;
  assign pipe_ecc_err.bank         = BANK;
  assign pipe_ecc_err.line         = {ecc_s4_q.tag, set_s4, BANK};
  assign pipe_ecc_err.core         = '0;
  assign pipe_ecc_err.way          = ecc_s4_q.way;
  assign pipe_ecc_err.syndrome     = ecc_s4_q.syndrome;

  assign pipe_policy_err_valid     = fwd_ok_s4 && policy_err_s4_q;
  assign pipe_policy_err.cls       = policy_err_cls_s4_q;
  assign pipe_policy_err.bank      = BANK;
  assign pipe_policy_err.line      = line_s4_q;
  assign pipe_policy_err.core      = core_s4_q;
  assign pipe_policy_err.way       = '0;
  assign pipe_policy_err.syndrome  = '0;

  // STAGE S4 OF THE PREVIOUS CYCLE
  logic fwd_ok_s5_q;
  set_idx_t set_s5_q;
  set_state_t state_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_ok_s5_q <= 1'b0;
    end else begin
      fwd_ok_s5_q <= fwd_ok_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_ok_s4) begin
      set_s5_q   <= set_s4;
      state_s5_q <= state_s4_q;
    end
  end

  // FORWARDING SOURCES, newest first
  assign fwd_src[0].valid = fwd_ok_s4;
  assign fwd_src[0].set   = set_s4;
  assign fwd_src[0].state = state_s4_q;
  assign fwd_src[1].valid = fwd_ok_s5_q;
  assign fwd_src[1].set   = set_s5_q;
  assign fwd_src[1].state = state_s5_q;

endmodule
