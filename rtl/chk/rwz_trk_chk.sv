// Bound checker of the transaction tracker.
module rwz_trk_chk
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PORTS
    // The checker reads only the fields that its properties need.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 trk_pipe_credit,
    input trk_idx_t             trk_pipe_alloc_entry,
    input logic                 pipe_trk_alloc_valid,
    input trk_alloc_t           pipe_trk_alloc,
    input logic                 trk_pipe_replay_valid,
    input trk_replay_t          trk_pipe_replay,
    input logic                 pipe_trk_replay_ready,
    input logic                 pipe_trk_search_valid_s1,
    input trk_search_t          pipe_trk_search_s1,
    input logic                 pipe_trk_update_valid_s4,
    input trk_update_t          pipe_trk_update_s4,
    input logic                 pipe_trk_search2_valid_s1,
    input trk_search_t          pipe_trk_search2_s1,
    input logic                 pipe_trk_update2_valid_s4,
    input trk_update_t          pipe_trk_update2_s4,
    input logic                 trk_pipe_swp_bi_avail_s3,
    input logic                 swp_trk_sweep_active,
    input logic                 trk_swp_bi_free,
    input logic                 trk_snp_alloc_valid,
    input trk_idx_t             trk_snp_alloc_entry,
    input logic                 trk_snp_start_valid,
    input snp_start_t           trk_snp_start,
    input logic           [1:0] trk_snp_relseen_valid,
    input trk_vec_t       [1:0] trk_snp_relseen_entries,
    input logic                 snp_trk_done_valid,
    input snp_done_t            snp_trk_done,
    input logic                 trk_mem_rd_valid,
    input mem_rd_req_t          trk_mem_rd,
    input logic                 mem_trk_rd_ready,
    input logic                 mem_trk_rd_done_valid,
    input mem_rd_done_t         mem_trk_rd_done,
    input logic                 mem_trk_byp_wr_done_valid,
    input trk_idx_t             mem_trk_byp_wr_done_entry,
    input logic                 trk_byp_wr_go_valid,
    input byp_go_t              trk_byp_wr_go,
    input logic                 trk_rtr_rsp_valid,
    input rtr_rsp_req_t         trk_rtr_rsp,
    input logic                 rtr_trk_rsp_ready,
    input logic                 rtr_trk_done_valid,
    input trk_idx_t             rtr_trk_done_entry,
    input llc_way_vec_t         trk_pipe_llc_pinned_s3,
    input llc_way_vec_t         trk_pipe_llc_pinned2_s3,
    input logic                 trk_llc_join_valid,
    input llc_data_join_t       trk_llc_join,
    /* verilator lint_on UNUSEDSIGNAL */

    // ENTRY STATE
    input logic       [    TRK_GENERAL-1:0] free_entries,
    input logic       [    TRK_GENERAL-1:0] kept_entries,
    input logic       [    TRK_GENERAL-1:0] waiting_entries,
    input logic       [    TRK_GENERAL-1:0] parked_entries,
    input logic       [    TRK_GENERAL-1:0] request_active,
    input logic       [    TRK_GENERAL-1:0] sweep_bi_entries,
    input logic       [    TRK_GENERAL-1:0] byp_q,
    input logic       [    TRK_GENERAL-1:0] byp_write_q,
    input logic       [    TRK_GENERAL-1:0] ready_q,
    input logic       [    TRK_GENERAL-1:0] bi_wait_q,
    input logic       [    TRK_GENERAL-1:0] snp_busy_q,
    input logic       [    TRK_GENERAL-1:0] mem_busy_q,
    input logic       [    TRK_GENERAL-1:0] data_ok_q,
    input logic       [    TRK_GENERAL-1:0] need_data_q,
    input logic       [    TRK_GENERAL-1:0] rsp_taken_q,
    input logic       [    TRK_GENERAL-1:0] free_onehot,
    input logic       [    TRK_GENERAL-1:0] alloc_onehot,
    input logic       [    TRK_GENERAL-1:0] replay_onehot,
    input logic       [    TRK_GENERAL-1:0] read_load_onehot,
    input logic       [TRK_BI_RESERVED-1:0] bi_active,
    input logic       [TRK_BI_RESERVED-1:0] bi_free_clean,
    input logic                             birth_valid,
    input logic                             sweep_birth,
    input logic                             kept_ready,
    input logic                             admit_valid_q,
    input line_addr_t                       entry_line      [TRK_ENTRIES],

    // LLC
    input trk_vec_t     later_busy,
    input trk_vec_t     join_pending,
    input trk_vec_t     pinned,
    input llc_way_idx_t pinned_way   [TRK_ENTRIES],
    input logic         bi_free_valid,
    input trk_idx_t     bi_free_entry
);

  localparam int unsigned GENERAL = TRK_GENERAL;
  localparam int unsigned COUNT_W = $clog2(TRK_ENTRIES + 1);
  localparam int unsigned BI_W = $clog2(TRK_BI_RESERVED);
  // A reserved BI entry that is free reaches the oldest entry parked for one within this many
  // cycles: the wake, then every older ready entry replaying ahead of it with stage A stalls.
  localparam int unsigned BI_WAKE_BOUND = 4 * TRK_ENTRIES + 16;
  localparam int unsigned BOUND_W = $clog2(BI_WAKE_BOUND + 1);

  typedef logic [GENERAL-1:0] gen_vec_t;

  logic checks_off;
  logic update_lookup;
  logic update_activate;
  logic update2_birth;
  logic [COUNT_W-1:0] allocated_q;
  logic [COUNT_W-1:0] state_count;
  logic [COUNT_W-1:0] held_count;
  logic two_states;
  logic duplicate_request;
  logic duplicate_bi;
  logic bi_start_early;
  logic bi_start_second;
  logic birth_behind_two_sweeps;
  trk_vec_t bi_entries;
  trk_vec_t bi_snooping_q;  // BI snooping until free
  logic [1:0] relseen_inactive;
  logic [BOUND_W-1:0] bi_wake_wait_q;
  logic bi_waiter_taken;
  logic [1:0] read_queued_q;
  gen_vec_t request_free;
  gen_vec_t open_entries;
  gen_vec_t lookup_entries;  // waiting, or admitted last cycle and written now
  // read by unit testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic trk_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  assign checks_off = !rst_n || !reset_seen;

  assign update_lookup = pipe_trk_update_valid_s4
                      && ((pipe_trk_update_s4.kind == OP_REQ) || (pipe_trk_update_s4.kind == OP_BYP));
  assign update_activate = update_lookup && !pipe_trk_update_s4.park;
  assign update2_birth = pipe_trk_update2_valid_s4 && (pipe_trk_update2_s4.kind == OP_SWP)
                      && pipe_trk_update2_s4.bi_valid;

  // IDLE
  assign trk_idle = ((free_entries | kept_entries) == '1) && !admit_valid_q && (bi_active == '0);

  // CREDITS
  // Admitted entries are counted here from admission writes and frees, apart from the tracker's
  // state. An admission is written into its entry a cycle after stage A offers it.
  assign request_free = free_onehot & request_active;
  assign open_entries = free_entries & ~alloc_onehot;
  assign lookup_entries = waiting_entries | alloc_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      allocated_q <= allocated_q + COUNT_W'(alloc_onehot != '0) - COUNT_W'(request_free != '0);
    end
  end

  assign held_count = COUNT_W'($countones(
      free_entries
  )) + COUNT_W'($countones(
      kept_entries
  )) + COUNT_W'($countones(
      sweep_bi_entries
  ));
  assign state_count = COUNT_W'($countones(
      free_entries
  )) + COUNT_W'($countones(
      kept_entries
  )) + COUNT_W'($countones(
      waiting_entries
  )) + COUNT_W'($countones(
      parked_entries
  )) + COUNT_W'($countones(
      request_active
  )) + COUNT_W'($countones(
      sweep_bi_entries
  ));

  always_comb begin
    two_states = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      two_states |= !$onehot(
          {
            free_entries[i],
            kept_entries[i],
            waiting_entries[i],
            parked_entries[i],
            request_active[i],
            sweep_bi_entries[i]
          }
      );
    end
  end

  credits_conserved :
  assert property (@(posedge clk) disable iff (checks_off) held_count + allocated_q == COUNT_W'(GENERAL));

  one_state_per_entry :
  assert property (@(posedge clk) disable iff (checks_off) !two_states && (state_count == COUNT_W'(GENERAL)));

  never_active_and_waiting :
  assert property (@(posedge clk) disable iff (checks_off)
    ((request_active | sweep_bi_entries) & (waiting_entries | parked_entries)) == '0);

  // One free entry may be withheld for the next sweep BI, never more.
  credit_only_with_free_entry :
  assert property (@(posedge clk) disable iff (checks_off) trk_pipe_credit |-> open_entries != '0);

  credit_with_two_free_entries :
  assert property (@(posedge clk) disable iff (checks_off) $countones(
      open_entries
  ) >= 2 |-> trk_pipe_credit);

  alloc_of_offered_free_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    pipe_trk_alloc_valid |-> trk_pipe_credit && (pipe_trk_alloc.entry == trk_pipe_alloc_entry)
        && open_entries[pipe_trk_alloc.entry]);

  admission_written_next_cycle :
  assert property (@(posedge clk) disable iff (checks_off)
    pipe_trk_alloc_valid |=> alloc_onehot == (gen_vec_t'(1) << $past(
      pipe_trk_alloc.entry
  )));

  one_free_per_cycle :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(free_onehot));

  // SWEEP BI COUNTERS
  // Cycles of the last sweep in which every sweep BI entry was in use, and in which fewer were in
  // use but the kept entry was not ready, read by the MOVE target test. They start again when the
  // walker starts a sweep.
  logic [31:0] phase_sweep_bi_full_cycles_q;
  logic [31:0] phase_kept_wait_cycles_q;
  logic active_q;
  logic sweep_bi_full;

  assign sweep_bi_full = $countones(sweep_bi_entries) == TRK_SWEEP_BI_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      phase_sweep_bi_full_cycles_q <= '0;
      phase_kept_wait_cycles_q <= '0;
    end else begin
      active_q <= swp_trk_sweep_active;
      if (swp_trk_sweep_active && !active_q) begin
        phase_sweep_bi_full_cycles_q <= '0;
        phase_kept_wait_cycles_q <= '0;
      end else if (swp_trk_sweep_active) begin
        phase_sweep_bi_full_cycles_q <= phase_sweep_bi_full_cycles_q + 32'(sweep_bi_full);
        phase_kept_wait_cycles_q <= phase_kept_wait_cycles_q + 32'(!sweep_bi_full && !kept_ready);
      end
    end
  end

  // SWEEP BIS
  sweep_bi_count_bounded :
  assert property (@(posedge clk) disable iff (checks_off) $countones(
      sweep_bi_entries
  ) <= TRK_SWEEP_BI_MAX);

  one_kept_entry :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(kept_entries));

  // The kept entry is only held while the walker runs a sweep.
  sweep_bi_offered_while_active :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_pipe_swp_bi_avail_s3 |-> swp_trk_sweep_active);

  kept_entry_returned_after_sweep :
  assert property (@(posedge clk) disable iff (checks_off)
    !swp_trk_sweep_active |=> kept_entries == '0);

  // The room flag of the walker, against the checker's own history of sweep passes in S1: low in the
  // cycle after one, and otherwise high while the sweep BIs and the two passes before it leave room.
  logic [2:0] pass_s1_history_q;  // bit 0 from the last cycle
  logic pass_s1;

  assign pass_s1 = pipe_trk_search2_valid_s1 && (pipe_trk_search2_s1.kind == OP_SWP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_s1_history_q <= '0;
    end else begin
      pass_s1_history_q <= {pass_s1_history_q[1:0], pass_s1};
    end
  end

  sweep_bi_free_flag :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_swp_bi_free == (!pass_s1_history_q[0] && ($countones(sweep_bi_entries)
        + int'(pass_s1_history_q[1]) + int'(pass_s1_history_q[2]) < TRK_SWEEP_BI_MAX)));

  kept_entry_plus_sweep_bis_bounded :
  assert property (@(posedge clk) disable iff (checks_off) $countones(
      sweep_bi_entries
  ) + $countones(
      kept_entries
  ) <= TRK_SWEEP_BI_MAX + 1);

  sweep_birth_after_avail :
  assert property (@(posedge clk) disable iff (checks_off) update2_birth |-> $past(
      trk_pipe_swp_bi_avail_s3
  ) && sweep_birth && kept_ready);

  sweep_birth_marked :
  assert property (@(posedge clk) disable iff (checks_off)
    update2_birth |-> pipe_trk_update2_s4.bi_sweep);

  traffic_birth_not_sweep :
  assert property (@(posedge clk) disable iff (checks_off)
    birth_valid |-> !pipe_trk_update_s4.bi_sweep);

  second_lane_kinds :
  assert property (@(posedge clk) disable iff (checks_off)
    pipe_trk_update2_valid_s4 |-> (pipe_trk_update2_s4.kind == OP_REL)
        || (pipe_trk_update2_s4.kind == OP_SWP));

  // LOOKUPS
  search_of_waiting_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    pipe_trk_search_valid_s1
        && ((pipe_trk_search_s1.kind == OP_REQ) || (pipe_trk_search_s1.kind == OP_BYP))
        |-> lookup_entries[pipe_trk_search_s1.entry]);

  update_of_waiting_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    update_lookup |-> waiting_entries[pipe_trk_update_s4.entry]);

  update_kind_matches_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    update_lookup |-> byp_q[pipe_trk_update_s4.entry] == (pipe_trk_update_s4.kind == OP_BYP));

  piece_needs_no_victim :
  assert property (@(posedge clk) disable iff (checks_off)
    update_lookup && (pipe_trk_update_s4.kind == OP_BYP)
        |-> !pipe_trk_update_s4.bi_valid && !pipe_trk_update_s4.park_for_bi
        && (pipe_trk_update_s4.snp_targets == '0));

  birth_has_free_bi_entry :
  assert property (@(posedge clk) disable iff (checks_off) birth_valid |-> bi_free_clean != '0);

  // ONE HOLDER PER LINE
  always_comb begin
    duplicate_request = 1'b0;
    duplicate_bi = 1'b0;
    bi_start_early = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      if (update_activate && request_active[i] && (entry_line[i] == pipe_trk_update_s4.line)
          && !free_onehot[i]) begin
        duplicate_request = 1'b1;
      end
      if (trk_snp_start_valid && trk_snp_start.is_bi && request_active[i]
          && (entry_line[i] == trk_snp_start.line)) begin
        bi_start_early = 1'b1;
      end
    end
    // A clean sweep leaves its line in the filter, so a victim may take a second BI of that line,
    // which then waits. Victim lines leave the filter at their lookup and are checked alone here.
    for (int i = 0; i < TRK_BI_RESERVED; i++) begin
      if (bi_active[i]) begin
        duplicate_bi |= birth_valid && (entry_line[GENERAL+i] == pipe_trk_update_s4.bi_line);
      end
    end
  end

  // SNOOPS OF ONE LINE
  // A second BI of a line may exist while the first snoops, but it must not start its own snoop
  // until the first has freed, so a core never holds two snoops of one line.
  assign bi_entries = {bi_active, sweep_bi_entries};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_snooping_q <= '0;
    end else begin
      bi_snooping_q <= (bi_snooping_q & bi_entries)
                     | ((trk_snp_start_valid && trk_snp_start.is_bi) ?
                        (trk_vec_t'(1) << trk_snp_start.entry) : trk_vec_t'('0));
    end
  end

  always_comb begin
    int traffic_sweeps;
    int second_sweeps;
    bi_start_second = 1'b0;
    traffic_sweeps  = 0;
    second_sweeps   = 0;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      if (trk_snp_start_valid && trk_snp_start.is_bi && (trk_snp_start.entry != TRK_W'(i))
          && bi_snooping_q[i] && bi_entries[i] && (entry_line[i] == trk_snp_start.line)) begin
        bi_start_second = 1'b1;
      end
    end
    for (int i = 0; i < GENERAL; i++) begin
      if (sweep_bi_entries[i] && (entry_line[i] == pipe_trk_update_s4.bi_line)) begin
        traffic_sweeps++;
      end
      if (sweep_bi_entries[i] && (entry_line[i] == pipe_trk_update2_s4.bi_line)) begin
        second_sweeps++;
      end
    end
    birth_behind_two_sweeps = (birth_valid && (traffic_sweeps > 1))
                           || (update2_birth && (second_sweeps > 1));
  end

  one_bi_snoop_per_line :
  assert property (@(posedge clk) disable iff (checks_off) !bi_start_second);

  // The wait count of a new BI has room for one request and one sweep BI of its line.
  birth_behind_one_sweep_bi :
  assert property (@(posedge clk) disable iff (checks_off) !birth_behind_two_sweeps);

  one_active_request_per_line :
  assert property (@(posedge clk) disable iff (checks_off) !duplicate_request);

  one_active_bi_per_line :
  assert property (@(posedge clk) disable iff (checks_off) !duplicate_bi);

  bi_snoops_after_request :
  assert property (@(posedge clk) disable iff (checks_off) !bi_start_early);

  always_comb begin
    relseen_inactive = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int i = 0; i < GENERAL; i++) begin
        relseen_inactive[lane] |= trk_snp_relseen_entries[lane][i]
            && !((request_active[i] && !byp_q[i]) || sweep_bi_entries[i]);
      end
      for (int i = 0; i < TRK_BI_RESERVED; i++) begin
        relseen_inactive[lane] |= trk_snp_relseen_entries[lane][GENERAL+i] && !bi_active[i];
      end
    end
  end

  relseen_only_active :
  assert property (@(posedge clk) disable iff (checks_off)
    (trk_snp_relseen_valid[0] |-> !relseen_inactive[0])
        and (trk_snp_relseen_valid[1] |-> !relseen_inactive[1]));

  relseen_only_for_releases :
  assert property (@(posedge clk) disable iff (checks_off)
    (trk_snp_relseen_valid[0] |-> pipe_trk_update_valid_s4 && (pipe_trk_update_s4.kind == OP_REL))
        and (trk_snp_relseen_valid[1] |-> pipe_trk_update2_valid_s4
        && (pipe_trk_update2_s4.kind == OP_REL)));

  // REPLAY
  replay_only_parked :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_pipe_replay_valid |-> parked_entries[trk_pipe_replay.entry]
        && ready_q[trk_pipe_replay.entry]
        && (trk_pipe_replay.line == entry_line[trk_pipe_replay.entry]));

  bi_wait_only_lookups :
  assert property (@(posedge clk) disable iff (checks_off)
    (bi_wait_q & ~(waiting_entries | parked_entries)) == '0);

  taken_replay_waits :
  assert property (@(posedge clk) disable iff (checks_off) (replay_onehot & ~waiting_entries) == '0);

  assign bi_waiter_taken = trk_pipe_replay_valid && pipe_trk_replay_ready
                        && bi_wait_q[trk_pipe_replay.entry];

  // While a reserved BI entry is free and an entry is parked for one, an entry in line for a BI
  // must replay within the bound. The count restarts on each such replay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_wake_wait_q <= '0;
    end else if ((bi_free_clean == '0) || ((parked_entries & bi_wait_q) == '0)
                 || bi_waiter_taken) begin
      bi_wake_wait_q <= '0;
    end else if (bi_wake_wait_q != BOUND_W'(BI_WAKE_BOUND)) begin
      bi_wake_wait_q <= bi_wake_wait_q + 1'b1;
    end
  end

  parked_for_bi_woken_in_bound :
  assert property (@(posedge clk) disable iff (checks_off)
    bi_wake_wait_q < BOUND_W'(BI_WAKE_BOUND));

  // COMPLETION
  response_after_snoop_and_data :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_rtr_rsp_valid |-> request_active[trk_rtr_rsp.entry] && !byp_q[trk_rtr_rsp.entry]
        && !snp_busy_q[trk_rtr_rsp.entry] && !mem_busy_q[trk_rtr_rsp.entry]
        && (data_ok_q[trk_rtr_rsp.entry] || !need_data_q[trk_rtr_rsp.entry]));

  free_of_answered_request :
  assert property (@(posedge clk) disable iff (checks_off)
    rtr_trk_done_valid |-> (rtr_trk_done_entry < TRK_W'(GENERAL))
        && request_active[rtr_trk_done_entry] && !byp_q[rtr_trk_done_entry]
        && rsp_taken_q[rtr_trk_done_entry]
        && !(trk_rtr_rsp_valid && (trk_rtr_rsp.entry == rtr_trk_done_entry)));

  snoop_done_of_busy_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    snp_trk_done_valid && (snp_trk_done.entry < TRK_W'(GENERAL))
        |-> (request_active[snp_trk_done.entry] && snp_busy_q[snp_trk_done.entry])
        || sweep_bi_entries[snp_trk_done.entry]);

  snoop_done_of_active_bi :
  assert property (@(posedge clk) disable iff (checks_off)
    snp_trk_done_valid && (snp_trk_done.entry >= TRK_W'(GENERAL))
        |-> bi_active[BI_W'(snp_trk_done.entry-TRK_W'(GENERAL))]);

  read_done_of_busy_entry :
  assert property (@(posedge clk) disable iff (checks_off)
    mem_trk_rd_done_valid |-> (mem_trk_rd_done.entry < TRK_W'(GENERAL))
        && request_active[mem_trk_rd_done.entry] && mem_busy_q[mem_trk_rd_done.entry]);

  memory_read_of_piece_kind :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_mem_rd_valid |-> trk_mem_rd.byp == byp_q[trk_mem_rd.entry]);

  // BYPASS PIECES
  write_go_of_active_write_piece :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_byp_wr_go_valid |-> request_active[trk_byp_wr_go.entry] && byp_write_q[trk_byp_wr_go.entry]);

  write_done_of_active_write_piece :
  assert property (@(posedge clk) disable iff (checks_off)
    mem_trk_byp_wr_done_valid |-> (mem_trk_byp_wr_done_entry < TRK_W'(GENERAL))
        && request_active[mem_trk_byp_wr_done_entry] && byp_write_q[mem_trk_byp_wr_done_entry]);

  // DEFERRED READ QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queued_q <= '0;
    end else begin
      read_queued_q <= read_queued_q + 2'(read_load_onehot != '0)
                     - 2'(trk_mem_rd_valid && mem_trk_rd_ready);
    end
  end

  read_load_one_entry :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(read_load_onehot));

  read_queue_within_two :
  assert property (@(posedge clk) disable iff (checks_off)
    (read_queued_q != 2'd3) && (trk_mem_rd_valid == (read_queued_q != 2'd0)));

  read_load_needs_room :
  assert property (@(posedge clk) disable iff (checks_off)
    (read_load_onehot != '0) |-> (read_queued_q != 2'd2));

  // LLC LATER OPS
  trk_vec_t live_entries;
  trk_vec_t freed_now;
  trk_vec_t joined_q;  // later op joined, entry not yet freed
  logic join_of_live;

  assign live_entries = {bi_active, request_active | sweep_bi_entries};
  assign freed_now = {
    bi_free_valid ? (TRK_BI_RESERVED'(1) << BI_W'(bi_free_entry - TRK_W'(GENERAL)))
                                    : TRK_BI_RESERVED'(0),
    free_onehot
  };
  assign join_of_live = live_entries[trk_llc_join.entry] && later_busy[trk_llc_join.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_q <= '0;
    end else begin
      joined_q <= (joined_q & ~freed_now)
                | (trk_llc_join_valid ? (trk_vec_t'(1) << trk_llc_join.entry) : trk_vec_t'('0));
    end
  end

  free_after_later_op :
  assert property (@(posedge clk) disable iff (checks_off)
    (freed_now & (later_busy | join_pending)) == '0);

  later_op_only_on_live_entries :
  assert property (@(posedge clk) disable iff (checks_off)
    ((later_busy | join_pending | pinned) & ~live_entries) == '0);

  one_later_op_per_lookup :
  assert property (@(posedge clk) disable iff (checks_off)
    update_activate && pipe_trk_update_s4.llc.later |-> !later_busy[pipe_trk_update_s4.entry]);

  join_names_entry_with_place :
  assert property (@(posedge clk) disable iff (checks_off)
    trk_llc_join_valid |-> join_of_live && !joined_q[trk_llc_join.entry]);

  // An owner snooped on a hit decides its later op from the snoop's done, so it must snoop.
  owner_hit_snoops :
  assert property (@(posedge clk) disable iff (checks_off)
    update_activate && (pipe_trk_update_s4.kind == OP_REQ) && pipe_trk_update_s4.llc.pin
        && !pipe_trk_update_s4.llc.fill |-> pipe_trk_update_s4.snp_targets != '0);

  later_op_of_piece_is_merge :
  assert property (@(posedge clk) disable iff (checks_off)
    update_activate && (pipe_trk_update_s4.kind == OP_BYP) && pipe_trk_update_s4.llc.later
        |-> pipe_trk_update_s4.llc.pin && byp_write_q[pipe_trk_update_s4.entry]);

  // PINNED WAYS OF A SEARCH
  // Every pin registered at the start of S3 on the searched set is answered, and every answered
  // way was pinned on that set by some entry since the search.
  localparam int unsigned PIN_HISTORY = 3;

  logic [1:0] search_valid_s2;
  logic [1:0] search_valid_s3;
  set_idx_t [1:0] search_set_s2;
  set_idx_t [1:0] search_set_s3;
  trk_vec_t pinned_history[PIN_HISTORY];
  set_idx_t pinned_set_history[PIN_HISTORY][TRK_ENTRIES];
  llc_way_idx_t pinned_way_history[PIN_HISTORY][TRK_ENTRIES];
  trk_vec_t pinned_history_q[PIN_HISTORY-1];
  set_idx_t pinned_set_history_q[PIN_HISTORY-1][TRK_ENTRIES];
  llc_way_idx_t pinned_way_history_q[PIN_HISTORY-1][TRK_ENTRIES];
  llc_way_vec_t [1:0] pinned_answer;
  llc_way_vec_t [1:0] pins_required;
  llc_way_vec_t [1:0] pins_allowed;

  // Row 0 is the current pins and the older rows come from registers of their own, so that no array
  // has both a combinational and a clocked writer.
  always_comb begin
    pinned_history[0] = pinned;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      pinned_set_history[0][i] = entry_line[i][LINE_SET_LSB+:SET_W];
      pinned_way_history[0][i] = pinned_way[i];
    end
    for (int k = 1; k < PIN_HISTORY; k++) begin
      pinned_history[k] = pinned_history_q[k-1];
      pinned_set_history[k] = pinned_set_history_q[k-1];
      pinned_way_history[k] = pinned_way_history_q[k-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_s2 <= '0;
      search_valid_s3 <= '0;
      for (int k = 1; k < PIN_HISTORY; k++) begin
        pinned_history_q[k-1] <= '0;
      end
    end else begin
      search_valid_s2 <= {pipe_trk_search2_valid_s1, pipe_trk_search_valid_s1};
      search_valid_s3 <= search_valid_s2;
      for (int k = 1; k < PIN_HISTORY; k++) begin
        pinned_history_q[k-1] <= pinned_history[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    search_set_s2 <= {
      pipe_trk_search2_s1.line[LINE_SET_LSB+:SET_W], pipe_trk_search_s1.line[LINE_SET_LSB+:SET_W]
    };
    search_set_s3 <= search_set_s2;
    for (int k = 1; k < PIN_HISTORY; k++) begin
      pinned_set_history_q[k-1] <= pinned_set_history[k-1];
      pinned_way_history_q[k-1] <= pinned_way_history[k-1];
    end
  end

  assign pinned_answer = {trk_pipe_llc_pinned2_s3, trk_pipe_llc_pinned_s3};

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      pins_required[lane] = '0;
      pins_allowed[lane]  = '0;
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (pinned[i] && (pinned_set_history[0][i] == search_set_s3[lane])) begin
          pins_required[lane] |= llc_way_vec_t'(1) << pinned_way[i];
        end
        for (int k = 0; k < PIN_HISTORY; k++) begin
          if (pinned_history[k][i] && (pinned_set_history[k][i] == search_set_s3[lane])) begin
            pins_allowed[lane] |= llc_way_vec_t'(1) << pinned_way_history[k][i];
          end
        end
      end
    end
  end

  pinned_answer_complete :
  assert property (@(posedge clk) disable iff (checks_off)
    (search_valid_s3[0] |-> (pins_required[0] & ~pinned_answer[0]) == '0)
        and (search_valid_s3[1] |-> (pins_required[1] & ~pinned_answer[1]) == '0));

  pinned_answer_only_pins_of_the_set :
  assert property (@(posedge clk) disable iff (checks_off)
    (search_valid_s3[0] |-> (pinned_answer[0] & ~pins_allowed[0]) == '0)
        and (search_valid_s3[1] |-> (pinned_answer[1] & ~pins_allowed[1]) == '0));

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
