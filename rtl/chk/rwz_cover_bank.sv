// Cover points of one bank: outcome table rows, full sets, BI pressure, release crossings, sweep errors.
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
    input core_vec_t  [TRK_ENTRIES-1:0] relseen
);

  // a set counts as nearly full in the tracker with this many general entries left
  localparam int unsigned NEARLY_FULL_FREE = 4;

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
  cover property (@(posedge clk) disable iff (!rst_n) read_shared && !lookup_hit);
  cover_row_rs_hit_not_owned :
  cover property (@(posedge clk) disable iff (!rst_n) read_shared && lookup_hit && !lookup_owned);
  cover_row_rs_owned :
  cover property (@(posedge clk) disable iff (!rst_n) read_shared && owned_by_other);
  cover_row_rs_owner_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) read_shared && owner_skipped);
  cover_row_ru_miss :
  cover property (@(posedge clk) disable iff (!rst_n) read_unique && !lookup_hit);
  cover_row_ru_hit_not_owned :
  cover property (@(posedge clk) disable iff (!rst_n) read_unique && lookup_hit && !lookup_owned);
  cover_row_ru_owned :
  cover property (@(posedge clk) disable iff (!rst_n) read_unique && owned_by_other);
  cover_row_ru_owner_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) read_unique && owner_skipped);
  cover_row_cu_held :
  cover property (@(posedge clk) disable iff (!rst_n) clean_unique && lookup_hit && lookup_requester_holds);
  cover_row_cu_not_held :
  cover property (@(posedge clk) disable iff (!rst_n)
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
  cover property (@(posedge clk) disable iff (!rst_n) release_write_back != '0);
  cover_row_evict :
  cover property (@(posedge clk) disable iff (!rst_n) release_evict != '0);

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
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && (lookup_kind == OP_REQ) && lookup_need_victim && all_ways_shared &&
      ($countones(
      free_entries
  ) <= NEARLY_FULL_FREE));
  cover_bi_entries_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) bi_active == '1);
  cover_park_for_bi :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && lookup_park_for_bi);

  // RELEASE CROSSING A SNOOP
  // The tracker does not tell the snoop engine's answers whether their entry is a BI, so the start
  // is kept here per entry.
  logic [TRK_ENTRIES-1:0] entry_bi_q;
  logic                   answer_taken;
  logic                   release_seen;
  logic                   answer_bi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_bi_q <= '0;
    end else if (snp_start_valid) begin
      entry_bi_q[snp_start_entry] <= snp_start_bi;
    end
  end

  assign answer_taken = srsp_take && srsp_expected;
  assign release_seen = relseen[srsp_entry][srsp_core];
  assign answer_bi    = entry_bi_q[srsp_entry];

  // RelComp before the snoop, then snoop before RelComp with the release looked up or not yet
  cover_cross_snoop_relcomp_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_taken && !answer_bi && (srsp_kind == SRSP_NO_COPY) && release_seen);
  cover_cross_snoop_pending_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_taken && !answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && release_seen);
  cover_cross_snoop_pending_unseen :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_taken && !answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && !release_seen);
  cover_corner_cross_bi_relcomp_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_taken && answer_bi && (srsp_kind == SRSP_NO_COPY) && release_seen);
  cover_corner_cross_bi_pending_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_taken && answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && release_seen);
  cover_corner_cross_bi_pending_unseen :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer_taken && answer_bi && (srsp_kind == SRSP_RELEASE_PENDING) && !release_seen);

  // SWEEP TAG ERROR
  logic sweep_uncorrected;

  assign sweep_uncorrected = (op_kind_s4[1] == OP_SWP) &&
      ((second_err_valid[0] && (second_err_cls[0] == ERR_ECC_UNCORRECTED)) ||
       (second_err_valid[1] && (second_err_cls[1] == ERR_ECC_UNCORRECTED)));

  cover_corner_sweep_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_uncorrected);

  /* verilator lint_on SYNCASYNCNET */

endmodule
