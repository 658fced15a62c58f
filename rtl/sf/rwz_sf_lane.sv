// One lookup lane of the snoop-filter pipeline, S1 to S4.
module rwz_sf_lane
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,

    // STAGE A
    input logic   valid_a,
    input logic   rel_a,       // the lane takes the release
    input sf_op_t rel_op_a,
    input sf_op_t other_op_a,

    // DOMAIN MASKS OF STAGE A
    input core_vec_t [NUM_CORES-1:0] core_dmask,

    // S1
    output logic   valid_s1,
    output sf_op_t op_s1,
    output logic   read_s1,   // the op reads its set

    // S2 READ AND FORWARDING
    input sf_codeword_t      [SUBARRAYS-1:0][NUM_WAYS-1:0] tag_rd_data,
    input plru_word_t        [SUBARRAYS-1:0]               plru_rd_data,
    input llc_tag_codeword_t [SUBARRAYS-1:0][LLC_WAYS-1:0] llc_tag_rd_data,
    input llc_plru_t         [SUBARRAYS-1:0]               llc_plru_rd_data,
    input set_write_t        [SUBARRAYS-1:0]               fwd_s4,
    input set_write_t        [SUBARRAYS-1:0]               fwd_s5,
    input sub_slot_t         [SUBARRAYS-1:0]               occupant_s3,

    // S3 MERGE SOURCES
    input set_state_t [LANES-1:0] lane_state_s4,

    // S3 DECISION
    output logic                       valid_s3,
    output sf_op_t                     op_s3,
    output set_state_t                 merged_s3,
    input  logic                       way_write_s3,
    input  way_idx_t                   way_s3,
    input  way_vec_t                   way_hot_s3,
    input  sf_entry_t                  way_entry_s3,
    input  sharer_cnt_t                way_sharers_s3,
    input  logic                       plru_write_s3,
    input  plru_t                      plru_next_s3,
    input  logic                       park_s3,
    input  llc_entry_t  [LLC_WAYS-1:0] llc_entry_next_s3,
    input  llc_plru_t                  llc_plru_next_s3,

    output logic [LANES-1:0] ahead_s3,  // the op directly ahead, on the same set, in that lane's S4

    // S3 VICTIM of the traffic lookup
    output logic     victim_free_s3,  // an invalid way is taken
    output way_idx_t victim_way_s3,
    output way_vec_t victim_hot_s3,

    // S3 LLC COMPARE
    input page_t llc_range_base,  // LLC maintenance range, stable during a sweep
    input page_t llc_range_limit,
    output llc_way_vec_t llc_hit_vec_s3,  // ways that hold the op's line
    output llc_way_vec_t llc_range_vec_s3,  // valid ways in the maintenance range
    input llc_way_vec_t llc_alloc_hot_s3,  // way that the decision gives the op's line
    input llc_way_vec_t [LANES-1:0] llc_kept_ahead_s4,
    input llc_way_vec_t [LANES-1:0] llc_alloc_range_ahead_s4,
    output llc_way_vec_t llc_kept_next_s4,  // valid ways of the written state that kept their line
    output llc_way_vec_t llc_alloc_range_next_s4,  // way allocated to the op's line, if in the range

    // S4
    output logic       valid_s4,
    output logic       park_s4,
    output sf_op_t     op_s4,
    output set_write_t write_s4,    // forwarding source valid
    output way_vec_t   wr_mask_s4,
    output way_idx_t   way_s4,

    // LLC WRITE
    output llc_way_vec_t llc_wr_mask_s4,
    output logic         llc_plru_write_s4,
    output llc_way_vec_t llc_alloc_s4,       // written valid from invalid or with a new tag

    // ERRORS of ops that did not park
    output logic           [ECC_ERR_KINDS-1:0] ecc_valid_s4,
    output err_event_t     [ECC_ERR_KINDS-1:0] ecc_s4,
    output logic           [ECC_ERR_KINDS-1:0] llc_ecc_valid_s4,
    output llc_err_event_t [ECC_ERR_KINDS-1:0] llc_ecc_s4
);

  // S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_a;
    end
  end

  // Both candidates are registered in every cycle and stage A's pick selects between them in S1.
  // The pick comes late out of the release arbitration, and this way it loads one flop rather than
  // the enable and select of the whole op.
  logic rel_s1_q;
  sf_op_t rel_op_s1_q;
  sf_op_t other_op_s1_q;

  always_ff @(posedge clk) begin
    rel_s1_q      <= rel_a;
    rel_op_s1_q   <= rel_op_a;
    other_op_s1_q <= other_op_a;
  end

  assign op_s1 = rel_s1_q ? rel_op_s1_q : other_op_s1_q;

  // A piece checks only its LLC ways. It still reads the filter row, so its set state stays whole
  // for the checker and the LLC decision.
  assign read_s1 = valid_s1;

  // the requester's domain mask
  sf_op_t op_masked_s1;

  always_comb begin
    op_masked_s1             = op_s1;
    op_masked_s1.domain_mask = core_dmask[op_s1.core];
  end

  // S2
  logic valid_s2_q;
  sf_op_t op_s2_q;
  set_idx_t set_s2;
  logic sub_s2;
  logic read_s2;
  sf_codeword_t [NUM_WAYS-1:0] fixed_s2;
  sf_codeword_t [NUM_WAYS-1:0] clean_s2;
  way_vec_t corrected_s2;
  way_vec_t uncorrectable_s2;
  logic [NUM_WAYS-1:0][SF_ECC_W-1:0] syndrome_s2;
  sharer_cnt_t [NUM_WAYS-1:0] ram_sharers_s2;
  set_state_t ram_state_s2;
  set_state_t state_s2;
  logic forwarded_s2;
  logic llc_forwarded_s2;
  way_vec_t scrub_s2;
  err_capture_t [ECC_ERR_KINDS-1:0] ecc_s2;
  way_vec_t [ECC_ERR_KINDS-1:0] bad_ways_s2;
  logic merge_next_s2;
  logic llc_merge_next_s2;
  logic [PLRU_SLOT_W-1:0] plru_slot_s2;
  llc_tag_codeword_t [LLC_WAYS-1:0] llc_fixed_s2;
  llc_tag_codeword_t [LLC_WAYS-1:0] llc_clean_s2;
  llc_way_vec_t llc_corrected_s2;
  llc_way_vec_t llc_uncorrectable_s2;
  logic [LLC_WAYS-1:0][LLC_TAG_ECC_W-1:0] llc_syndrome_s2;
  llc_way_vec_t llc_scrub_s2;
  llc_way_vec_t [ECC_ERR_KINDS-1:0] llc_bad_ways_s2;
  llc_err_capture_t [ECC_ERR_KINDS-1:0] llc_ecc_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2_q <= op_masked_s1;
    end
  end

  assign set_s2  = op_s2_q.line[LINE_TAG_LSB-1:LINE_SET_LSB];
  assign sub_s2  = set_s2[0];
  assign read_s2 = op_s2_q.kind != OP_BYP;  // pieces leave the filter part unchecked

  // check and correct every way
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way_s2
    core_vec_t raw_presence;
    core_vec_t fixed_presence;
    sharer_cnt_t raw_sharers;
    logic gained;
    logic lost;

    rwz_secded_dec #(
        .DATA_W   (SF_ENTRY_W),
        .HAMMING_W(SF_ECC_W - 1)
    ) u_dec (
        .codeword_in  (tag_rd_data[sub_s2][w]),
        .codeword_out (fixed_s2[w]),
        .corrected    (corrected_s2[w]),
        .uncorrectable(uncorrectable_s2[w]),
        .syndrome     (syndrome_s2[w])
    );

    // an uncorrectable way reads as invalid and is written back that way
    assign clean_s2[w] = uncorrectable_s2[w] ? '0 : fixed_s2[w];

    // Sharers are counted on the raw read, beside the check, and moved by one where the correction
    // flips a presence bit. This keeps the adders off the decoder's output.
    assign raw_presence = tag_rd_data[sub_s2][w][NUM_CORES-1:0];  // low field of an entry
    assign fixed_presence = fixed_s2[w][NUM_CORES-1:0];
    assign gained = (fixed_presence & ~raw_presence) != '0;
    assign lost = (raw_presence & ~fixed_presence) != '0;

    rwz_sf_sharer_count u_count (
        .presence(raw_presence),
        .sharers (raw_sharers)
    );

    always_comb begin
      if (uncorrectable_s2[w]) begin
        ram_sharers_s2[w] = '0;
      end else if (gained) begin
        ram_sharers_s2[w] = raw_sharers + 1'b1;
      end else if (lost) begin
        ram_sharers_s2[w] = raw_sharers - 1'b1;
      end else begin
        ram_sharers_s2[w] = raw_sharers;
      end
    end
  end

  // pLRU slot of the set
  assign plru_slot_s2 = set_s2[1+:PLRU_SLOT_W];

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      ram_state_s2.entry[w] = sf_entry_t'(clean_s2[w][SF_ENTRY_W-1:0]);
    end
  end

  assign ram_state_s2.sharers = ram_sharers_s2;
  assign ram_state_s2.plru    = plru_rd_data[sub_s2][plru_slot_s2];

  // LLC CHECK
  // The LLC ways are checked beside the filter ways and join the set state at the same forwarding
  // select, so they add no level to S2.
  for (genvar w = 0; w < LLC_WAYS; w++) begin : g_llc_way_s2
    rwz_secded_dec #(
        .DATA_W   (LLC_ENTRY_W),
        .HAMMING_W(LLC_TAG_HAMMING_W)
    ) u_llc_dec (
        .codeword_in  (llc_tag_rd_data[sub_s2][w]),
        .codeword_out (llc_fixed_s2[w]),
        .corrected    (llc_corrected_s2[w]),
        .uncorrectable(llc_uncorrectable_s2[w]),
        .syndrome     (llc_syndrome_s2[w])
    );

    assign llc_clean_s2[w] = llc_uncorrectable_s2[w] ? '0 : llc_fixed_s2[w];
    assign ram_state_s2.llc_entry[w] = llc_entry_t'(llc_clean_s2[w][LLC_ENTRY_W-1:0]);
  end

  assign ram_state_s2.llc_plru = llc_plru_rd_data[sub_s2];

  // The RAM misses the writes of the three ops ahead on the sub-array. The op in S4 replaces the
  // whole set, else the op that wrote in the cycle before, and S3 merges the third one. A piece is a
  // source for the LLC part alone, so the ops behind it still check the filter ways it left unchecked.
  always_comb begin
    state_s2         = ram_state_s2;
    forwarded_s2     = 1'b0;
    llc_forwarded_s2 = 1'b0;
    if (fwd_s4[sub_s2].valid && fwd_s4[sub_s2].filter && (fwd_s4[sub_s2].set == set_s2)) begin
      state_s2.entry   = fwd_s4[sub_s2].state.entry;
      state_s2.sharers = fwd_s4[sub_s2].state.sharers;
      state_s2.plru    = fwd_s4[sub_s2].state.plru;
      forwarded_s2     = 1'b1;
    end else if (fwd_s5[sub_s2].valid && fwd_s5[sub_s2].filter && (fwd_s5[sub_s2].set == set_s2)) begin
      state_s2.entry   = fwd_s5[sub_s2].state.entry;
      state_s2.sharers = fwd_s5[sub_s2].state.sharers;
      state_s2.plru    = fwd_s5[sub_s2].state.plru;
      forwarded_s2     = 1'b1;
    end
    if (fwd_s4[sub_s2].valid && (fwd_s4[sub_s2].set == set_s2)) begin
      state_s2.llc_entry = fwd_s4[sub_s2].state.llc_entry;
      state_s2.llc_plru  = fwd_s4[sub_s2].state.llc_plru;
      llc_forwarded_s2   = 1'b1;
    end else if (fwd_s5[sub_s2].valid && (fwd_s5[sub_s2].set == set_s2)) begin
      state_s2.llc_entry = fwd_s5[sub_s2].state.llc_entry;
      state_s2.llc_plru  = fwd_s5[sub_s2].state.llc_plru;
      llc_forwarded_s2   = 1'b1;
    end
  end

  assign scrub_s2 = (forwarded_s2 || !read_s2) ? '0 : (corrected_s2 | uncorrectable_s2);
  assign llc_scrub_s2 = llc_forwarded_s2 ? '0 : (llc_corrected_s2 | llc_uncorrectable_s2);

  // The lowest erring way of each kind is captured here. The ways are counted in S3, off the
  // decoders' path.
  assign bad_ways_s2[0] = (read_s2 && !forwarded_s2) ? corrected_s2 : '0;
  assign bad_ways_s2[1] = (read_s2 && !forwarded_s2) ? uncorrectable_s2 : '0;

  rwz_sf_err_capture u_capture_corrected (
      .enable  (read_s2 && !forwarded_s2),
      .cls     (ERR_ECC_CORRECTED),
      .ways    (corrected_s2),
      .fixed   (fixed_s2),
      .syndrome(syndrome_s2),
      .capture (ecc_s2[0])
  );

  rwz_sf_err_capture u_capture_uncorrected (
      .enable  (read_s2 && !forwarded_s2),
      .cls     (ERR_ECC_UNCORRECTED),
      .ways    (uncorrectable_s2),
      .fixed   (fixed_s2),
      .syndrome(syndrome_s2),
      .capture (ecc_s2[1])
  );

  // LLC ERROR CAPTURE
  assign llc_bad_ways_s2[0] = llc_forwarded_s2 ? '0 : llc_corrected_s2;
  assign llc_bad_ways_s2[1] = llc_forwarded_s2 ? '0 : llc_uncorrectable_s2;

  always_comb begin
    for (int kind = 0; kind < ECC_ERR_KINDS; kind++) begin
      llc_ecc_s2[kind].valid = llc_bad_ways_s2[kind] != '0;
      llc_ecc_s2[kind].way   = '0;
      for (int w = LLC_WAYS - 1; w >= 0; w--) begin
        if (llc_bad_ways_s2[kind][w]) begin
          llc_ecc_s2[kind].way = LLC_WAY_W'(w);
        end
      end
      llc_ecc_s2[kind].tag      = llc_fixed_s2[llc_ecc_s2[kind].way][TAG_W-1:0];
      llc_ecc_s2[kind].syndrome = llc_syndrome_s2[llc_ecc_s2[kind].way];
    end
  end

  // the op now in S3 on this sub-array reaches S4 as this op reaches S3, unless it parks
  assign llc_merge_next_s2 = valid_s2_q && occupant_s3[sub_s2].valid &&
                             (occupant_s3[sub_s2].set == set_s2);
  assign merge_next_s2 = llc_merge_next_s2 && occupant_s3[sub_s2].filter;

  // S3
  logic valid_s3_q;
  set_state_t state_s3_q;
  way_vec_t scrub_s3_q;
  err_capture_t [ECC_ERR_KINDS-1:0] ecc_s3_q;
  way_vec_t [ECC_ERR_KINDS-1:0] bad_ways_s3_q;
  logic [ECC_ERR_KINDS-1:0][ERR_COUNT_W-1:0] bad_count_s3;
  logic merge_s3_q;  // the S4 state of a lane replaces the read one
  logic llc_merge_s3_q;  // the same for the LLC part, also from a piece
  logic [NUM_WAYS:0] keep_s3_q;  // per way, then the pLRU: take the read state
  logic [LANES-1:0][NUM_WAYS:0] take_s3_q;  // per way, then the pLRU: take that lane's S4 state
  way_vec_t scrub_s3;
  err_capture_t [ECC_ERR_KINDS-1:0] ecc_s3;
  llc_way_vec_t llc_scrub_s3_q;
  llc_err_capture_t [ECC_ERR_KINDS-1:0] llc_ecc_s3_q;
  llc_way_vec_t [ECC_ERR_KINDS-1:0] llc_bad_ways_s3_q;
  logic [LLC_WAYS:0] llc_keep_s3_q;  // per LLC way, then the LLC pLRU: take the read state
  logic [LANES-1:0][LLC_WAYS:0] llc_take_s3_q;  // as take_s3_q, LLC ways and LLC pLRU
  llc_way_vec_t llc_scrub_s3;
  llc_err_capture_t [ECC_ERR_KINDS-1:0] llc_ecc_s3;
  logic [ECC_ERR_KINDS-1:0][LLC_ERR_COUNT_W-1:0] llc_bad_count_s3;
  set_state_t state_next_s3;
  way_vec_t wr_mask_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q     <= 1'b0;
      merge_s3_q     <= 1'b0;
      llc_merge_s3_q <= 1'b0;
      keep_s3_q      <= '0;
      take_s3_q      <= '0;
      llc_keep_s3_q  <= '0;
      llc_take_s3_q  <= '0;
    end else begin
      valid_s3_q     <= valid_s2_q;
      merge_s3_q     <= merge_next_s2;
      llc_merge_s3_q <= llc_merge_next_s2;
      keep_s3_q      <= {(NUM_WAYS + 1) {!merge_next_s2}};
      llc_keep_s3_q  <= {(LLC_WAYS + 1) {!llc_merge_next_s2}};
      for (int lane = 0; lane < LANES; lane++) begin
        take_s3_q[lane] <= {(NUM_WAYS + 1) {merge_next_s2 && (occupant_s3[sub_s2].lane == 1'(lane))}};
        llc_take_s3_q[lane] <= {(LLC_WAYS + 1) {llc_merge_next_s2 && (occupant_s3[sub_s2].lane == 1'(lane))}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      op_s3             <= op_s2_q;
      state_s3_q        <= state_s2;
      scrub_s3_q        <= scrub_s2;
      ecc_s3_q          <= ecc_s2;
      bad_ways_s3_q     <= bad_ways_s2;
      llc_scrub_s3_q    <= llc_scrub_s2;
      llc_ecc_s3_q      <= llc_ecc_s2;
      llc_bad_ways_s3_q <= llc_bad_ways_s2;
    end
  end

  assign valid_s3 = valid_s3_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ahead
    assign ahead_s3[lane] = llc_take_s3_q[lane][0];
  end

  // LLC TAG COMPARE
  // The own line is compared in S2 on the corrected and forwarded ways, beside the sharer counts.
  // A merge in S3 compares again on the S4 state of the op directly ahead, which comes from flops,
  // so the S3 decision never waits for a compare behind the merge.
  // The maintenance range takes two page compares per way, too long to follow the merge, so the op
  // ahead hands on its own range vector instead. Its ways keep their lines, apart from the way that
  // it allocates to its own line, whose page it compared in S2.
  localparam int unsigned PAGE_IN_LINE_LSB = PAGE_LSB - LINE_OFFSET_W;
  localparam int unsigned COMPARE_W = 1 << $clog2(PAGE_W);

  function automatic llc_way_vec_t llc_holds(llc_entry_t [LLC_WAYS-1:0] ways, tag_t tag);
    llc_way_vec_t found;
    for (int w = 0; w < LLC_WAYS; w++) begin
      found[w] = ways[w].valid && (ways[w].tag == tag);
    end
    return found;
  endfunction

  // page order as a balanced tree of greater and equal pairs
  function automatic logic page_at_least(page_t value, page_t bound);
    logic [COMPARE_W-1:0] greater;
    logic [COMPARE_W-1:0] equal;
    greater = '0;
    equal = '1;
    greater[PAGE_W-1:0] = value & ~bound;
    equal[PAGE_W-1:0] = ~(value ^ bound);
    for (int width = COMPARE_W; width > 1; width = width / 2) begin
      for (int pair = 0; pair < width / 2; pair++) begin
        greater[pair] = greater[2*pair+1] || (equal[2*pair+1] && greater[2*pair]);
        equal[pair]   = equal[2*pair+1] && equal[2*pair];
      end
    end
    return greater[0] || equal[0];
  endfunction

  function automatic llc_way_vec_t llc_in_range(llc_entry_t [LLC_WAYS-1:0] ways,
                                                logic [LINE_TAG_LSB-1:0] set_bank, page_t base,
                                                page_t limit);
    llc_way_vec_t found;
    for (int w = 0; w < LLC_WAYS; w++) begin
      page_t page;
      page = page_t'(line_addr_t'({ways[w].tag, set_bank}) >> PAGE_IN_LINE_LSB);
      found[w] = ways[w].valid && page_at_least(page, base) && page_at_least(limit, page);
    end
    return found;
  endfunction

  llc_way_vec_t llc_hit_s3_q;
  llc_way_vec_t llc_range_s3_q;

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      llc_hit_s3_q <= llc_holds(state_s2.llc_entry, op_s2_q.line[LINE_ADDR_W-1:LINE_TAG_LSB]);
      llc_range_s3_q <= llc_in_range(
          state_s2.llc_entry, op_s2_q.line[LINE_TAG_LSB-1:0], llc_range_base, llc_range_limit
      );
    end
  end

  // The S2 state of this op is the state that the op ahead started from, so a way that the op ahead
  // left on its line takes this op's own compare. Only the way that it allocated takes its vector.
  // The range is then always compared in one cycle, which matters when the scope changes while
  // same-set ops follow each other.
  always_comb begin
    llc_hit_vec_s3   = llc_keep_s3_q[0] ? llc_hit_s3_q : '0;
    llc_range_vec_s3 = llc_keep_s3_q[0] ? llc_range_s3_q : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (llc_take_s3_q[lane][0]) begin
        llc_range_vec_s3 = llc_range_vec_s3 | llc_alloc_range_ahead_s4[lane] |
                           (llc_kept_ahead_s4[lane] & llc_range_s3_q);
        llc_hit_vec_s3 = llc_hit_vec_s3 |
            llc_holds(lane_state_s4[lane].llc_entry, op_s3.line[LINE_ADDR_W-1:LINE_TAG_LSB]);
      end
    end
  end

  // VICTIM OF EACH SOURCE
  // The victim is chosen on the read state and on the S4 state of each lane at once, each from its
  // own flops, and the merge selects then pick one result. The selects fan out to the whole set, so
  // the victim choice no longer waits behind them. They are the same for every way, so the first
  // one stands for all.
  logic     [LANES:0] source_free;
  way_idx_t [LANES:0] source_way;
  way_vec_t [LANES:0] source_hot;

  for (genvar source = 0; source <= LANES; source++) begin : g_victim
    sharer_cnt_t [NUM_WAYS-1:0] source_sharers;
    plru_t                      source_plru;
    way_vec_t                   source_valid;

    if (source == LANES) begin : g_read
      assign source_sharers = state_s3_q.sharers;
      assign source_plru    = state_s3_q.plru;
      for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
        assign source_valid[w] = state_s3_q.entry[w].valid;
      end
    end else begin : g_ahead
      assign source_sharers = lane_state_s4[source].sharers;
      assign source_plru    = lane_state_s4[source].plru;
      for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
        assign source_valid[w] = lane_state_s4[source].entry[w].valid;
      end
    end

    rwz_sf_replace u_replace (
        .way_valid (source_valid),
        .sharers   (source_sharers),
        .plru      (source_plru),
        .free_found(source_free[source]),
        .way       (source_way[source]),
        .way_hot   (source_hot[source])
    );
  end

  always_comb begin
    victim_free_s3 = keep_s3_q[0] && source_free[LANES];
    victim_way_s3  = keep_s3_q[0] ? source_way[LANES] : '0;
    victim_hot_s3  = keep_s3_q[0] ? source_hot[LANES] : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (take_s3_q[lane][0]) begin
        victim_free_s3 = victim_free_s3 | source_free[lane];
        victim_way_s3  = victim_way_s3 | source_way[lane];
        victim_hot_s3  = victim_hot_s3 | source_hot[lane];
      end
    end
  end

  // MERGE OF THE OP AHEAD
  // The source is chosen in S2 and held in one select flop per way, so the merge is a single
  // AND-OR level whose selects each drive one way.
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      merged_s3.entry[w]   = keep_s3_q[w] ? state_s3_q.entry[w] : '0;
      merged_s3.sharers[w] = keep_s3_q[w] ? state_s3_q.sharers[w] : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (take_s3_q[lane][w]) begin
          merged_s3.entry[w]   = merged_s3.entry[w] | lane_state_s4[lane].entry[w];
          merged_s3.sharers[w] = merged_s3.sharers[w] | lane_state_s4[lane].sharers[w];
        end
      end
    end
    merged_s3.plru = keep_s3_q[NUM_WAYS] ? state_s3_q.plru : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (take_s3_q[lane][NUM_WAYS]) begin
        merged_s3.plru = merged_s3.plru | lane_state_s4[lane].plru;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      merged_s3.llc_entry[w] = llc_keep_s3_q[w] ? state_s3_q.llc_entry[w] : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (llc_take_s3_q[lane][w]) begin
          merged_s3.llc_entry[w] = merged_s3.llc_entry[w] | lane_state_s4[lane].llc_entry[w];
        end
      end
    end
    merged_s3.llc_plru = llc_keep_s3_q[LLC_WAYS] ? state_s3_q.llc_plru : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (llc_take_s3_q[lane][LLC_WAYS]) begin
        merged_s3.llc_plru = merged_s3.llc_plru | lane_state_s4[lane].llc_plru;
      end
    end
  end

  assign scrub_s3 = merge_s3_q ? '0 : scrub_s3_q;

  always_comb begin
    ecc_s3 = ecc_s3_q;
    if (merge_s3_q) begin
      ecc_s3[0].valid = 1'b0;
      ecc_s3[1].valid = 1'b0;
    end
  end

  always_comb begin
    for (int kind = 0; kind < ECC_ERR_KINDS; kind++) begin
      bad_count_s3[kind] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        bad_count_s3[kind] = bad_count_s3[kind] + ERR_COUNT_W'(bad_ways_s3_q[kind][w]);
      end
    end
  end

  // LLC scrub and errors, dropped where the op ahead wrote the set
  assign llc_scrub_s3 = llc_merge_s3_q ? '0 : llc_scrub_s3_q;

  always_comb begin
    for (int kind = 0; kind < ECC_ERR_KINDS; kind++) begin
      llc_ecc_s3[kind]       = llc_ecc_s3_q[kind];
      llc_ecc_s3[kind].valid = llc_ecc_s3_q[kind].valid && !llc_merge_s3_q;
      llc_bad_count_s3[kind] = '0;
      for (int w = 0; w < LLC_WAYS; w++) begin
        llc_bad_count_s3[kind] = llc_bad_count_s3[kind] + LLC_ERR_COUNT_W'(llc_bad_ways_s3_q[kind][w]);
      end
    end
  end

  // NEW SET STATE
  always_comb begin
    state_next_s3 = merged_s3;
    wr_mask_s3    = scrub_s3;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (way_write_s3 && way_hot_s3[w]) begin
        state_next_s3.entry[w]   = way_entry_s3;
        state_next_s3.sharers[w] = way_sharers_s3;
        wr_mask_s3[w]            = 1'b1;
      end
    end
    if (plru_write_s3) begin
      state_next_s3.plru = plru_next_s3;
    end
    state_next_s3.llc_entry = llc_entry_next_s3;
    state_next_s3.llc_plru  = llc_plru_next_s3;
  end

  // S4
  logic valid_s4_q;
  logic park_s4_q;
  set_state_t state_s4_q;
  err_capture_t [ECC_ERR_KINDS-1:0] ecc_s4_q;
  logic [ECC_ERR_KINDS-1:0][ERR_COUNT_W-1:0] bad_count_s4_q;
  set_idx_t set_s4;
  llc_entry_t [LLC_WAYS-1:0] llc_entry_old_s4_q;  // LLC ways before the S3 decision
  llc_plru_t llc_plru_old_s4_q;
  llc_way_vec_t llc_scrub_s4_q;
  llc_err_capture_t [ECC_ERR_KINDS-1:0] llc_ecc_s4_q;
  logic [ECC_ERR_KINDS-1:0][LLC_ERR_COUNT_W-1:0] llc_bad_count_s4_q;
  llc_way_vec_t llc_changed_s4;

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
      op_s4              <= op_s3;
      state_s4_q         <= state_next_s3;
      wr_mask_s4         <= wr_mask_s3;
      way_s4             <= way_s3;
      ecc_s4_q           <= ecc_s3;
      bad_count_s4_q     <= bad_count_s3;
      llc_entry_old_s4_q <= merged_s3.llc_entry;
      llc_plru_old_s4_q  <= merged_s3.llc_plru;
      llc_scrub_s4_q     <= llc_scrub_s3;
      llc_ecc_s4_q       <= llc_ecc_s3;
      llc_bad_count_s4_q <= llc_bad_count_s3;
    end
  end

  assign valid_s4 = valid_s4_q;
  assign park_s4 = park_s4_q;
  assign set_s4 = op_s4.line[LINE_TAG_LSB-1:LINE_SET_LSB];

  // Parked ops write nothing and are never forwarded. A piece writes its LLC ways alone, since its
  // filter write mask stays clear.
  assign write_s4.valid = valid_s4_q && !park_s4_q;
  assign write_s4.filter = op_s4.kind != OP_BYP;
  assign write_s4.set = set_s4;
  assign write_s4.state = state_s4_q;

  // LLC WRITE
  // The ways that S3 changed are found here by comparing with the state it started from, which
  // keeps the compare out of S3.
  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      llc_changed_s4[w] = state_s4_q.llc_entry[w] != llc_entry_old_s4_q[w];
    end
  end

  assign llc_wr_mask_s4 = llc_scrub_s4_q | llc_changed_s4;
  assign llc_plru_write_s4 = state_s4_q.llc_plru != llc_plru_old_s4_q;

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      llc_alloc_s4[w] = state_s4_q.llc_entry[w].valid &&
                        (!llc_entry_old_s4_q[w].valid ||
                         (state_s4_q.llc_entry[w].tag != llc_entry_old_s4_q[w].tag));
    end
  end

  // ERRORS
  for (genvar kind = 0; kind < ECC_ERR_KINDS; kind++) begin : g_ecc
    assign ecc_valid_s4[kind]    = write_s4.valid && ecc_s4_q[kind].valid;
    assign ecc_s4[kind].cls      = ecc_s4_q[kind].cls;
    assign ecc_s4[kind].count    = bad_count_s4_q[kind];
    assign ecc_s4[kind].bank     = op_s4.line[LINE_BANK_LSB+:BANK_W];
    assign ecc_s4[kind].line     = {ecc_s4_q[kind].tag, set_s4, op_s4.line[LINE_BANK_LSB+:BANK_W]};
    assign ecc_s4[kind].core     = '0;
    assign ecc_s4[kind].way      = ecc_s4_q[kind].way;
    assign ecc_s4[kind].syndrome = ecc_s4_q[kind].syndrome;
  end

  for (genvar kind = 0; kind < ECC_ERR_KINDS; kind++) begin : g_llc_ecc
    assign llc_ecc_valid_s4[kind] = write_s4.valid && llc_ecc_s4_q[kind].valid;
    assign llc_ecc_s4[kind].cls = (kind == 0) ? LLC_ERR_TAG_CORRECTED : LLC_ERR_TAG_UNCORRECTED;
    assign llc_ecc_s4[kind].count = llc_bad_count_s4_q[kind];
    assign llc_ecc_s4[kind].bank = op_s4.line[LINE_BANK_LSB+:BANK_W];
    assign llc_ecc_s4[kind].line = {
      llc_ecc_s4_q[kind].tag, set_s4, op_s4.line[LINE_BANK_LSB+:BANK_W]
    };
    assign llc_ecc_s4[kind].way = llc_ecc_s4_q[kind].way;
    assign llc_ecc_s4[kind].word = '0;
    assign llc_ecc_s4[kind].syndrome = {1'b0, llc_ecc_s4_q[kind].syndrome};
  end

  // LLC RANGE OF THE WRITTEN STATE
  // The op behind merges this op's state while its own S2 compare runs in this op's S3, so the own
  // line is compared here against the same scope.
  llc_way_vec_t llc_alloc_hot_s4_q;
  logic llc_own_range_s4_q;
  page_t own_page_s3;

  assign own_page_s3 = page_t'(op_s3.line >> PAGE_IN_LINE_LSB);

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      llc_alloc_hot_s4_q <= llc_alloc_hot_s3;
      llc_own_range_s4_q <= page_at_least(own_page_s3, llc_range_base) &&
                            page_at_least(llc_range_limit, own_page_s3);
    end
  end

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      llc_kept_next_s4[w] = state_s4_q.llc_entry[w].valid && !llc_alloc_hot_s4_q[w];
      llc_alloc_range_next_s4[w] = state_s4_q.llc_entry[w].valid && llc_alloc_hot_s4_q[w] &&
                                   llc_own_range_s4_q;
    end
  end

endmodule
