// Bound checker of the transaction tracker: handshakes, entry life cycle and per-line ordering.
module rwz_trk_chk
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PORTS
    // The checker reads only the fields that its properties need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         trk_pipe_credit,
    input trk_idx_t     trk_pipe_alloc_entry,
    input logic         pipe_trk_alloc_valid,
    input trk_alloc_t   pipe_trk_alloc,
    input logic         trk_pipe_replay_valid,
    input trk_replay_t  trk_pipe_replay,
    input logic         pipe_trk_replay_ready,
    input logic         pipe_trk_search_valid_s1,
    input trk_search_t  pipe_trk_search_s1,
    input logic         pipe_trk_update_valid_s4,
    input trk_update_t  pipe_trk_update_s4,
    input logic         trk_snp_start_valid,
    input snp_start_t   trk_snp_start,
    input logic         trk_snp_relseen_valid,
    input trk_vec_t     trk_snp_relseen_entries,
    input logic         snp_trk_done_valid,
    input snp_done_t    snp_trk_done,
    input logic         trk_mem_rd_valid,
    input mem_rd_req_t  trk_mem_rd,
    input logic         mem_trk_rd_ready,
    input logic         mem_trk_rd_done_valid,
    input mem_rd_done_t mem_trk_rd_done,
    input logic         trk_rtr_rsp_valid,
    input rtr_rsp_req_t trk_rtr_rsp,
    input logic         rtr_trk_rsp_ready,
    input logic         rtr_trk_done_valid,
    input trk_idx_t     rtr_trk_done_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // ENTRY STATE
    input logic       [    TRK_GENERAL-1:0] free_entries,
    input logic       [    TRK_GENERAL-1:0] waiting_entries,
    input logic       [    TRK_GENERAL-1:0] parked_entries,
    input logic       [    TRK_GENERAL-1:0] request_active,
    input logic       [    TRK_GENERAL-1:0] ready_q,
    input logic       [    TRK_GENERAL-1:0] snp_busy_q,
    input logic       [    TRK_GENERAL-1:0] mem_busy_q,
    input logic       [    TRK_GENERAL-1:0] data_ok_q,
    input logic       [    TRK_GENERAL-1:0] need_data_q,
    input logic       [    TRK_GENERAL-1:0] rsp_taken_q,
    input logic       [TRK_BI_RESERVED-1:0] bi_active,
    input logic       [TRK_BI_RESERVED-1:0] bi_free_clean,
    input logic                             birth_valid,
    input line_addr_t                       entry_line     [TRK_ENTRIES]
);

  localparam int unsigned GENERAL = TRK_GENERAL;
  localparam int unsigned COUNT_W = $clog2(TRK_ENTRIES + 1);
  localparam int unsigned BI_W = $clog2(TRK_BI_RESERVED);

  logic checks_off;
  logic update_request;
  logic update_activate;
  logic [COUNT_W-1:0] allocated_q;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] state_count;
  logic duplicate_request;
  logic duplicate_bi;
  logic bi_start_early;
  logic relseen_inactive;

  // Lint takes a disable on rst_n itself for a synchronous use of the asynchronous reset.
  assign checks_off = !rst_n;
  assign update_request = pipe_trk_update_valid_s4 && (pipe_trk_update_s4.kind != OP_REL);
  assign update_activate = update_request && !pipe_trk_update_s4.park;

  // CREDITS
  // Entries are counted here from admissions and frees, apart from the tracker's own state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else if (pipe_trk_alloc_valid != rtr_trk_done_valid) begin
      allocated_q <= pipe_trk_alloc_valid ? allocated_q + 1'b1 : allocated_q - 1'b1;
    end
  end

  assign free_count = COUNT_W'($countones(free_entries));
  assign state_count = COUNT_W'($countones(
      free_entries
  ) + $countones(
      waiting_entries
  ) + $countones(
      parked_entries
  ) + $countones(
      request_active
  ));

  credits_conserved :
  assert property (@(posedge clk) disable iff (checks_off) free_count + allocated_q == COUNT_W'(GENERAL));

  one_state_per_entry :
  assert property (@(posedge clk) disable iff (checks_off) state_count == COUNT_W'(GENERAL));

  credit_matches_free :
  assert property (@(posedge clk) disable iff (checks_off) trk_pipe_credit == (free_entries != '0));

  alloc_of_offered_free_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    pipe_trk_alloc_valid |-> trk_pipe_credit && (pipe_trk_alloc.entry == trk_pipe_alloc_entry)
        && free_entries[pipe_trk_alloc.entry]);

  // LOOKUPS
  search_of_waiting_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    pipe_trk_search_valid_s1 && (pipe_trk_search_s1.kind != OP_REL)
        |-> waiting_entries[pipe_trk_search_s1.entry]);

  update_of_waiting_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    update_request |-> waiting_entries[pipe_trk_update_s4.entry]);

  birth_has_free_bi_entry :
  assert property (@(posedge clk) disable iff (checks_off) birth_valid |-> bi_free_clean != '0);

  // ONE HOLDER PER LINE
  always_comb begin
    duplicate_request = 1'b0;
    duplicate_bi = 1'b0;
    bi_start_early = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      if (update_activate && request_active[i] && (entry_line[i] == pipe_trk_update_s4.line)
          && !(rtr_trk_done_valid && (rtr_trk_done_entry == TRK_W'(i)))) begin
        duplicate_request = 1'b1;
      end
      if (trk_snp_start_valid && trk_snp_start.is_bi && request_active[i]
          && (entry_line[i] == trk_snp_start.line)) begin
        bi_start_early = 1'b1;
      end
    end
    for (int i = 0; i < TRK_BI_RESERVED; i++) begin
      if (birth_valid && bi_active[i]
          && (entry_line[GENERAL+i] == pipe_trk_update_s4.bi_line)) begin
        duplicate_bi = 1'b1;
      end
    end
  end

  one_active_request_per_line :
  assert property (@(posedge clk) disable iff (checks_off) !duplicate_request);

  one_active_bi_per_line :
  assert property (@(posedge clk) disable iff (checks_off) !duplicate_bi);

  bi_snoops_after_request :
  assert property (@(posedge clk) disable iff (checks_off) !bi_start_early);

  always_comb begin
    relseen_inactive = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      relseen_inactive |= trk_snp_relseen_entries[i] && !request_active[i];
    end
    for (int i = 0; i < TRK_BI_RESERVED; i++) begin
      relseen_inactive |= trk_snp_relseen_entries[GENERAL+i] && !bi_active[i];
    end
  end

  relseen_only_active :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_snp_relseen_valid |-> !relseen_inactive);

  // REPLAY
  replay_only_parked :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_pipe_replay_valid |-> parked_entries[trk_pipe_replay.entry]
        && ready_q[trk_pipe_replay.entry]);

  // COMPLETION
  response_after_snoop_and_data :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_rtr_rsp_valid |-> request_active[trk_rtr_rsp.entry] && !snp_busy_q[trk_rtr_rsp.entry]
        && !mem_busy_q[trk_rtr_rsp.entry]
        && (data_ok_q[trk_rtr_rsp.entry] || !need_data_q[trk_rtr_rsp.entry]));

  free_of_answered_request :
  assert property (@(posedge clk) disable iff (checks_off)
    rtr_trk_done_valid |-> (rtr_trk_done_entry < TRK_W'(GENERAL))
        && request_active[rtr_trk_done_entry] && rsp_taken_q[rtr_trk_done_entry]
        && !(trk_rtr_rsp_valid && (trk_rtr_rsp.entry == rtr_trk_done_entry)));

  snoop_done_of_busy_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    snp_trk_done_valid && (snp_trk_done.entry < TRK_W'(GENERAL))
        |-> request_active[snp_trk_done.entry] && snp_busy_q[snp_trk_done.entry]);

  snoop_done_of_active_bi :
  assert property (@(posedge clk) disable iff (checks_off)
    snp_trk_done_valid && (snp_trk_done.entry >= TRK_W'(GENERAL))
        |-> bi_active[BI_W'(snp_trk_done.entry-TRK_W'(GENERAL))]);

  read_done_of_busy_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    mem_trk_rd_done_valid |-> (mem_trk_rd_done.entry < TRK_W'(GENERAL))
        && request_active[mem_trk_rd_done.entry] && mem_busy_q[mem_trk_rd_done.entry]);

  // HANDSHAKES
  replay_held :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_pipe_replay_valid && !pipe_trk_replay_ready
        |=> trk_pipe_replay_valid && $stable(
      trk_pipe_replay
  ));

  memory_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ));

  response_held :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_rtr_rsp_valid && !rtr_trk_rsp_ready |=> trk_rtr_rsp_valid && $stable(
      trk_rtr_rsp
  ));

endmodule
