// Assertions on the snoop-filter pipeline: stage A handshakes, one update per op, parking and forwarding.

// The checker takes whole port structs and reads only the fields that its properties need.
/* verilator lint_off UNUSEDSIGNAL */
module rwz_sf_pipe_chk
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic         ing_pipe_req_valid,
    input ing_req_t     ing_pipe_req,
    input logic         pipe_ing_req_ready,
    input logic         ing_pipe_rel_valid,
    input ing_rel_t     ing_pipe_rel,
    input logic         pipe_ing_rel_ready,
    input logic         trk_pipe_replay_valid,
    input logic         pipe_trk_replay_ready,
    input logic         trk_pipe_credit,
    input trk_idx_t     trk_pipe_alloc_entry,
    input logic         pipe_trk_alloc_valid,
    input trk_alloc_t   pipe_trk_alloc,
    input logic         pipe_trk_search_valid_s1,
    input trk_search_t  pipe_trk_search_s1,
    input logic         pipe_trk_update_valid_s4,
    input trk_update_t  pipe_trk_update_s4,
    input logic         pipe_mem_rd_valid_s3,
    input mem_rd_req_t  pipe_mem_rd_s3,
    input logic         pipe_rtr_relcomp_valid_s4,
    input rtr_relcomp_t pipe_rtr_relcomp_s4,
    input logic         swp_pipe_init_valid,
    input row_idx_t     swp_pipe_init_row,
    input logic         pipe_ecc_err_valid,
    input err_event_t   pipe_ecc_err,
    input logic         pipe_policy_err_valid,

    // INTERNALS
    input logic                         init_done_q,
    input logic                         valid_s3_q,
    input logic                         request_s3,
    input logic                         park_s3,
    input logic                         merge_s3,
    input logic                         valid_s4_q,
    input logic                         park_s4_q,
    input line_addr_t                   line_s4_q,
    input core_idx_t                    core_s4_q,
    input logic                         release_s4_q,
    input sf_codeword_t [ NUM_WAYS-1:0] state_codeword_s4,
    input logic         [SUBARRAYS-1:0] tag_wr_en,
    input logic         [SUBARRAYS-1:0] plru_wr_en
);

  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS_PER_SUBARRAY - 1);

  logic rel_xfer;
  logic replay_xfer;
  logic req_xfer;
  sf_entry_t [NUM_WAYS-1:0] entry_s4;
  logic tags_distinct_s4;
  logic requester_present_s4;
  logic releaser_gone_s4;
  logic [TAG_W-1:0] tag_s4;

  assign rel_xfer    = ing_pipe_rel_valid && pipe_ing_rel_ready;
  assign replay_xfer = trk_pipe_replay_valid && pipe_trk_replay_ready;
  assign req_xfer    = ing_pipe_req_valid && pipe_ing_req_ready;

  // S4 SET CONTENTS
  assign tag_s4 = line_s4_q[LINE_ADDR_W-1:LINE_TAG_LSB];

  always_comb begin
    tags_distinct_s4     = 1'b1;
    requester_present_s4 = 1'b0;
    releaser_gone_s4     = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      entry_s4[w] = sf_entry_t'(state_codeword_s4[w][SF_ENTRY_W-1:0]);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int v = w + 1; v < NUM_WAYS; v++) begin
        if (entry_s4[w].valid && entry_s4[v].valid && (entry_s4[w].tag == entry_s4[v].tag)) begin
          tags_distinct_s4 = 1'b0;
        end
      end
      if (entry_s4[w].valid && (entry_s4[w].tag == tag_s4)) begin
        if (entry_s4[w].presence[core_s4_q]) begin
          requester_present_s4 = 1'b1;
          releaser_gone_s4     = 1'b0;
        end
      end
    end
  end

  // Assertions sample the reset in disable iff while the design resets its flops asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // STAGE A
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rel_xfer, replay_xfer, req_xfer}));

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rel_xfer || replay_xfer || req_xfer) |-> init_done_q);

  a_init_done_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done_q
  ) |-> $past(
      swp_pipe_init_valid && (swp_pipe_init_row == LAST_ROW)
  ));

  a_req_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_ing_req_ready |-> trk_pipe_credit && !rel_xfer && !trk_pipe_replay_valid);

  a_replay_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_trk_replay_ready |-> !rel_xfer);

  // a release waits at most one slot after two releases in a row
  a_release_yields_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ing_pipe_rel_valid && !pipe_ing_rel_ready && $past(
      rel_xfer
  ) |-> ##1 pipe_ing_rel_ready);

  a_alloc_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_trk_alloc_valid == req_xfer);

  a_alloc_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_alloc_valid |-> (pipe_trk_alloc.entry == trk_pipe_alloc_entry) &&
                   (pipe_trk_alloc.line == ing_pipe_req.line) && (pipe_trk_alloc.core == ing_pipe_req.core));

  a_release_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_xfer |=> pipe_trk_search_valid_s1 && (pipe_trk_search_s1.kind == OP_REL) &&
                   (pipe_trk_search_s1.line == $past(
      ing_pipe_rel.line
  )));

  // ONE UPDATE PER OP, THREE CYCLES AFTER ITS SEARCH
  a_search_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_trk_search_valid_s1 == $past(
      rel_xfer || replay_xfer || req_xfer
  ));

  a_update_per_search :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_trk_update_valid_s4 == $past(
      pipe_trk_search_valid_s1, 3
  ));

  a_update_matches_search :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_update_valid_s4 |->
                   (pipe_trk_update_s4.line == $past(
      pipe_trk_search_s1.line, 3
  )) && (pipe_trk_update_s4.kind == $past(
      pipe_trk_search_s1.kind, 3
  )) && (pipe_trk_update_s4.kind == OP_REL || pipe_trk_update_s4.entry == $past(
      pipe_trk_search_s1.entry, 3
  )));

  a_relcomp_with_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_rtr_relcomp_valid_s4 == (pipe_trk_update_valid_s4 && pipe_trk_update_s4.kind == OP_REL));

  a_relcomp_core :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_rtr_relcomp_valid_s4 |-> pipe_rtr_relcomp_s4.core == pipe_trk_update_s4.rel_core);

  // PARKING
  a_release_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.kind == OP_REL |-> !pipe_trk_update_s4.park);

  a_park_for_bi_is_park :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.park_for_bi |-> pipe_trk_update_s4.park);

  a_parked_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s4_q && park_s4_q |-> (tag_wr_en == '0) && (plru_wr_en == '0));

  a_parked_logs_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s4_q && park_s4_q |-> !pipe_ecc_err_valid && !pipe_policy_err_valid);

  a_parked_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.park |->
                   !pipe_trk_update_s4.bi_valid && !pipe_trk_update_s4.mem_read_s3);

  a_park_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_update_valid_s4 |-> pipe_trk_update_s4.park == park_s4_q);

  a_read_never_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_mem_rd_valid_s3 |-> valid_s3_q && request_s3 && !park_s3);

  a_read_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_mem_rd_valid_s3 |=> pipe_trk_update_valid_s4 && pipe_trk_update_s4.mem_read_s3 &&
                   (pipe_trk_update_s4.entry == $past(
      pipe_mem_rd_s3.entry
  )) && pipe_trk_update_s4.need_data && !pipe_trk_update_s4.owner_snooped);

  a_read_only_from_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_trk_update_valid_s4 && pipe_trk_update_s4.mem_read_s3 |-> $past(
      pipe_mem_rd_valid_s3
  ));

  // FORWARDING AND EAGER UPDATE
  a_merge_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) merge_s3 |-> valid_s4_q && !park_s4_q);

  a_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s4_q && !park_s4_q |-> tags_distinct_s4);

  a_requester_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s4_q && !park_s4_q && !release_s4_q |-> requester_present_s4);

  a_releaser_removed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_s4_q && release_s4_q |-> releaser_gone_s4);

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n) swp_pipe_init_valid |-> !valid_s4_q);

  // ERRORS
  a_ecc_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_ecc_err_valid |-> (pipe_ecc_err.bank == BANK) &&
                   (pipe_ecc_err.cls inside {ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED}));

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */
