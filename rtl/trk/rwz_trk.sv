// Transaction tracker of one bank: entries, hazard CAM, replay, back-invalidation entries and completion.
module rwz_trk
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADMISSION AND REPLAY
    output logic        trk_pipe_credit,
    output trk_idx_t    trk_pipe_alloc_entry,
    input  logic        pipe_trk_alloc_valid,
    input  trk_alloc_t  pipe_trk_alloc,
    output logic        trk_pipe_replay_valid,
    output trk_replay_t trk_pipe_replay,
    input  logic        pipe_trk_replay_ready,

    // PIPELINE
    input  logic        pipe_trk_search_valid_s1,
    input  trk_search_t pipe_trk_search_s1,
    output logic        trk_pipe_hazard_s3,
    output logic        trk_pipe_bi_avail_s3,
    input  logic        pipe_trk_update_valid_s4,
    input  trk_update_t pipe_trk_update_s4,

    // SNOOP ENGINE
    output logic       trk_snp_alloc_valid,
    output trk_idx_t   trk_snp_alloc_entry,
    output logic       trk_snp_start_valid,
    output snp_start_t trk_snp_start,
    output logic       trk_snp_relseen_valid,
    output trk_vec_t   trk_snp_relseen_entries,
    output core_idx_t  trk_snp_relseen_core,
    input  logic       snp_trk_done_valid,
    // The dirty flag only matters to the writeback buffer, which the snoop engine already fed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_done_t  snp_trk_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // MEMORY MASTER
    output logic         trk_mem_rd_valid,
    output mem_rd_req_t  trk_mem_rd,
    input  logic         mem_trk_rd_ready,
    input  logic         mem_trk_rd_done_valid,
    input  mem_rd_done_t mem_trk_rd_done,

    // RESPONSE ROUTER
    output logic         trk_rtr_rsp_valid,
    output rtr_rsp_req_t trk_rtr_rsp,
    input  logic         rtr_trk_rsp_ready,
    input  core_vec_t    rtr_trk_core_ready,
    input  logic         rtr_trk_done_valid,
    input  trk_idx_t     rtr_trk_done_entry,

    // STATUS
    output logic trk_idle
);

  localparam int unsigned GENERAL = TRK_GENERAL;
  localparam int unsigned RESERVED = TRK_BI_RESERVED;

  typedef logic [GENERAL-1:0] gen_vec_t;
  typedef logic [RESERVED-1:0] bi_vec_t;

  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_WAITING = 2'd1,  // lookup in flight
    ENTRY_PARKED  = 2'd2,
    ENTRY_ACTIVE  = 2'd3
  } entry_state_e;

  function automatic gen_vec_t decode(input logic valid, input trk_idx_t entry);
    gen_vec_t onehot;
    for (int i = 0; i < GENERAL; i++) begin
      onehot[i] = valid && (entry == TRK_W'(i));
    end
    return onehot;
  endfunction

  function automatic trk_idx_t encode(input gen_vec_t onehot);
    trk_idx_t entry;
    entry = '0;
    for (int i = 0; i < GENERAL; i++) begin
      entry |= TRK_W'(i) & {TRK_W{onehot[i]}};
    end
    return entry;
  endfunction

  function automatic bi_vec_t bi_decode(input trk_idx_t entry);
    bi_vec_t onehot;
    for (int i = 0; i < RESERVED; i++) begin
      onehot[i] = (entry == TRK_W'(GENERAL + i));
    end
    return onehot;
  endfunction

  // GENERAL ENTRIES
  entry_state_e state_q[GENERAL];
  gen_vec_t ready_q;  // parked and queued for replay
  gen_vec_t bi_wait_q;  // in line for the next free BI entry
  gen_vec_t park_bi_q;  // last park was for want of a BI entry
  gen_vec_t snp_busy_q;
  gen_vec_t mem_busy_q;
  gen_vec_t read_wanted_q;  // deferred memory read not yet offered
  gen_vec_t data_ok_q;
  gen_vec_t need_data_q;
  gen_vec_t read_s3_q;
  gen_vec_t read_err_q;
  gen_vec_t rsp_taken_q;  // loaded into the response offer
  core_idx_t core_q[GENERAL];
  req_opcode_e opcode_q[GENERAL];
  req_id_t id_q[GENERAL];
  rsp_opcode_e rsp_opcode_q[GENERAL];

  gen_vec_t free_entries;
  gen_vec_t waiting_entries;
  gen_vec_t parked_entries;
  gen_vec_t request_active;
  trk_vec_t active_entries;
  trk_vec_t freed_entries;
  bi_vec_t bi_active;

  // EVENTS
  // The requester's core comes from admission, so the copy in the update is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  trk_update_t update;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_request;
  logic update_activate;
  logic update_park;
  logic update_release;
  logic request_snoop;
  logic birth_valid;
  gen_vec_t alloc_onehot;
  gen_vec_t activate_onehot;
  gen_vec_t park_onehot;
  gen_vec_t replay_onehot;
  gen_vec_t request_free_onehot;
  gen_vec_t snoop_done_onehot;
  gen_vec_t read_done_onehot;
  gen_vec_t read_load_onehot;
  gen_vec_t rsp_load_onehot;
  logic replay_fire;

  // CAM AND AGE
  line_addr_t entry_line[TRK_ENTRIES];
  logic [GENERAL-1:0] older[GENERAL];
  logic [GENERAL-1:0] older_s3;
  logic note_s4;
  trk_vec_t match_s4;
  trk_vec_t request_free_match;
  gen_vec_t bi_free_match;
  gen_vec_t birth_match;

  // BI ENTRIES
  trk_idx_t birth_entry;
  bi_vec_t birth_onehot;
  bi_vec_t bi_free_clean;
  line_addr_t bi_line[RESERVED];
  logic bi_clean_valid;
  trk_idx_t bi_clean_entry;
  logic bi_start_valid;
  snp_start_t bi_start;
  logic bi_free_valid;
  trk_idx_t bi_free_entry;

  // WAKE AND REPLAY
  gen_vec_t wake_request_line;
  gen_vec_t wake_bi_line;
  gen_vec_t oldest_bi_waiter;
  gen_vec_t wake_bi_entry;
  gen_vec_t wake;
  gen_vec_t replay_candidates;
  gen_vec_t replay_oldest;
  gen_vec_t replay_offer;
  logic replay_hold_q;
  gen_vec_t replay_hold_entry_q;

  // RESPONSE AND DEFERRED READ OFFERS
  core_vec_t core_free;
  gen_vec_t rsp_candidates;
  gen_vec_t rsp_grant;
  trk_idx_t rsp_grant_index;
  logic rsp_grant_valid;
  logic rsp_load;
  logic rsp_valid_q;
  rtr_rsp_req_t rsp_q;
  gen_vec_t read_grant;
  trk_idx_t read_grant_index;
  logic read_grant_valid;
  logic read_load;
  logic read_valid_q;
  mem_rd_req_t read_q;

  // NEXT ENTRY FLAGS
  gen_vec_t ready_d;
  gen_vec_t bi_wait_d;
  gen_vec_t snp_busy_d;
  gen_vec_t mem_busy_d;
  gen_vec_t read_wanted_d;
  gen_vec_t data_ok_d;
  gen_vec_t read_err_d;
  gen_vec_t rsp_taken_d;


  // STATE VECTORS
  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      free_entries[i] = (state_q[i] == ENTRY_FREE);
      waiting_entries[i] = (state_q[i] == ENTRY_WAITING);
      parked_entries[i] = (state_q[i] == ENTRY_PARKED);
      request_active[i] = (state_q[i] == ENTRY_ACTIVE);
    end
  end

  assign active_entries = {bi_active, request_active};
  assign freed_entries = {
    bi_free_valid ? bi_decode(bi_free_entry) : bi_vec_t'('0), request_free_onehot
  };

  // EVENTS
  assign update = pipe_trk_update_s4;
  assign update_request = pipe_trk_update_valid_s4 && (update.kind != OP_REL);
  assign update_activate = update_request && !update.park;
  assign update_park = update_request && update.park;
  assign update_release = pipe_trk_update_valid_s4 && (update.kind == OP_REL);
  assign request_snoop = update_activate && (update.snp_targets != '0);
  assign birth_valid = update_activate && update.bi_valid;

  assign alloc_onehot = decode(pipe_trk_alloc_valid, pipe_trk_alloc.entry);
  assign activate_onehot = decode(update_activate, update.entry);
  assign park_onehot = decode(update_park, update.entry);
  assign replay_fire = trk_pipe_replay_valid && pipe_trk_replay_ready;
  assign replay_onehot = replay_fire ? replay_offer : '0;
  assign request_free_onehot = decode(rtr_trk_done_valid, rtr_trk_done_entry);
  assign snoop_done_onehot = decode(snp_trk_done_valid, snp_trk_done.entry);
  assign read_done_onehot = decode(mem_trk_rd_done_valid, mem_trk_rd_done.entry);
  assign read_load_onehot = (read_load && read_grant_valid) ? read_grant : '0;
  assign rsp_load_onehot = (rsp_load && rsp_grant_valid) ? rsp_grant : '0;

  // ADMISSION
  // Each bit looks at all bits below it at once, so the pick is a tree rather than a chain.
  always_comb begin
    gen_vec_t lowest_free;
    for (int i = 0; i < GENERAL; i++) begin
      lowest_free[i] = free_entries[i]
                    && ((free_entries & gen_vec_t'((64'(1) << i) - 64'(1))) == '0);
    end
    trk_pipe_alloc_entry = encode(lowest_free);
  end

  assign trk_pipe_credit = (free_entries != '0);

  // CAM
  rwz_trk_cam u_cam (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (pipe_trk_alloc_valid),
      .alloc_entry       (pipe_trk_alloc.entry),
      .alloc_line        (pipe_trk_alloc.line),
      .birth_valid       (birth_valid),
      .birth_entry       (birth_entry),
      .birth_line        (update.bi_line),
      .entry_line        (entry_line),
      .active_entries    (active_entries),
      .pending_entries   (waiting_entries | parked_entries),
      .older             (older),
      .freed_entries     (freed_entries),
      .bi_free_valid     (bi_free_valid),
      .bi_free_entry     (bi_free_entry),
      .request_free_valid(rtr_trk_done_valid),
      .request_free_entry(rtr_trk_done_entry),
      .search_valid_s1   (pipe_trk_search_valid_s1),
      .search_s1         (pipe_trk_search_s1),
      .hazard_s3         (trk_pipe_hazard_s3),
      .older_s3          (older_s3),
      .note_s4           (note_s4),
      .match_s4          (match_s4),
      .request_free_match(request_free_match),
      .bi_free_match     (bi_free_match),
      .birth_match       (birth_match)
  );

  rwz_trk_age #(
      .ENTRIES(GENERAL)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(pipe_trk_alloc_valid),
      .alloc_entry(pipe_trk_alloc.entry),
      .older      (older)
  );

  // BI ENTRIES
  always_comb begin
    for (int i = 0; i < RESERVED; i++) begin
      bi_line[i] = entry_line[GENERAL+i];
    end
  end

  rwz_trk_bi u_bi (
      .clk          (clk),
      .rst_n        (rst_n),
      .birth_valid  (birth_valid),
      .birth_blocked((birth_match & request_active) != '0),
      .birth_targets(update.bi_targets),
      .birth_owned  (update.bi_owned),
      .birth_owner  (update.bi_owner),
      .birth_entry  (birth_entry),
      .birth_onehot (birth_onehot),
      .free_clean   (bi_free_clean),
      .bi_line      (bi_line),
      .unblock      (request_free_match[TRK_ENTRIES-1:GENERAL]),
      .alloc_busy   (update_activate),
      .start_busy   (request_snoop),
      .clean_valid  (bi_clean_valid),
      .clean_entry  (bi_clean_entry),
      .start_valid  (bi_start_valid),
      .start        (bi_start),
      .done_valid   (snp_trk_done_valid),
      .done_entry   (snp_trk_done.entry),
      .active       (bi_active),
      .free_valid   (bi_free_valid),
      .free_entry   (bi_free_entry)
  );

  // BI entries go out in age order, so a lookup gets one only when no older entry is in line.
  always_comb begin
    logic older_waiter;
    older_waiter = (bi_wait_d & older_s3) != '0;
    trk_pipe_bi_avail_s3 = ((bi_free_clean & ~birth_onehot) != '0) && !older_waiter;
  end

  // WAKE
  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_wake_request_line (
      .candidates(parked_entries & request_free_match[GENERAL-1:0]),
      .older     (older),
      .oldest    (wake_request_line)
  );

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_wake_bi_line (
      .candidates(parked_entries & bi_free_match),
      .older     (older),
      .oldest    (wake_bi_line)
  );

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_oldest_bi_waiter (
      .candidates(bi_wait_q),
      .older     (older),
      .oldest    (oldest_bi_waiter)
  );

  // The oldest entry in line for a BI entry is requeued while one is free. It is a level, not
  // an event, because a younger lookup never takes the entry kept for it.
  assign wake_bi_entry = ((bi_free_clean & ~birth_onehot) != '0) ?
      (oldest_bi_waiter & parked_entries & park_bi_q & ~ready_q) : '0;
  assign wake = wake_request_line | wake_bi_line | wake_bi_entry;

  // REPLAY OFFER
  assign replay_candidates = parked_entries & ready_q;

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_replay_oldest (
      .candidates(replay_candidates),
      .older     (older),
      .oldest    (replay_oldest)
  );

  assign replay_offer = replay_hold_q ? replay_hold_entry_q : replay_oldest;
  assign trk_pipe_replay_valid = replay_hold_q || (replay_candidates != '0);

  always_comb begin
    core_idx_t core;
    logic [$bits(req_opcode_e)-1:0] opcode;
    req_id_t id;
    line_addr_t line;
    core = '0;
    opcode = '0;
    id = '0;
    line = '0;
    for (int i = 0; i < GENERAL; i++) begin
      core |= core_q[i] & {CORE_W{replay_offer[i]}};
      opcode |= opcode_q[i] & {$bits(req_opcode_e) {replay_offer[i]}};
      id |= id_q[i] & {REQ_ID_W{replay_offer[i]}};
      line |= entry_line[i] & {LINE_ADDR_W{replay_offer[i]}};
    end
    trk_pipe_replay.entry = encode(replay_offer);
    trk_pipe_replay.core = core;
    trk_pipe_replay.opcode = req_opcode_e'(opcode);
    trk_pipe_replay.id = id;
    trk_pipe_replay.line = line;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_hold_q <= 1'b0;
      replay_hold_entry_q <= '0;
    end else begin
      replay_hold_q <= trk_pipe_replay_valid && !pipe_trk_replay_ready;
      if (trk_pipe_replay_valid && !pipe_trk_replay_ready) begin
        replay_hold_entry_q <= replay_offer;
      end
    end
  end

  // ENTRY FLAGS
  always_comb begin
    ready_d = (park_onehot & {GENERAL{note_s4}})
            | (parked_entries & ~replay_onehot & (ready_q | wake));
    bi_wait_d = (bi_wait_q & ~activate_onehot) | (park_onehot & {GENERAL{update.park_for_bi}});

    snp_busy_d = snp_busy_q & ~snoop_done_onehot;
    mem_busy_d = (mem_busy_q | read_load_onehot) & ~read_done_onehot;
    data_ok_d = data_ok_q | read_done_onehot
              | (snoop_done_onehot & {GENERAL{snp_trk_done.data_in_slot}});
    read_wanted_d = (read_wanted_q
                  | (snoop_done_onehot & need_data_q & ~read_s3_q
                     & {GENERAL{!snp_trk_done.data_in_slot}})) & ~read_load_onehot;
    read_err_d = read_err_q | (read_done_onehot & {GENERAL{mem_trk_rd_done.err}});
    rsp_taken_d = rsp_taken_q | rsp_load_onehot;

    // a request that proceeds starts its completion afresh
    for (int i = 0; i < GENERAL; i++) begin
      if (activate_onehot[i]) begin
        snp_busy_d[i] = (update.snp_targets != '0);
        mem_busy_d[i] = update.mem_read_s3;
        data_ok_d[i] = 1'b0;
        read_wanted_d[i] = update.need_data && !update.mem_read_s3 && (update.snp_targets == '0);
        read_err_d[i] = 1'b0;
        rsp_taken_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < GENERAL; i++) begin
        state_q[i] <= ENTRY_FREE;
      end
      ready_q <= '0;
      bi_wait_q <= '0;
      park_bi_q <= '0;
      snp_busy_q <= '0;
      mem_busy_q <= '0;
      read_wanted_q <= '0;
      data_ok_q <= '0;
      need_data_q <= '0;
      read_s3_q <= '0;
      read_err_q <= '0;
      rsp_taken_q <= '0;
    end else begin
      for (int i = 0; i < GENERAL; i++) begin
        unique case (state_q[i])
          ENTRY_FREE: begin
            if (alloc_onehot[i]) begin
              state_q[i] <= ENTRY_WAITING;
            end
          end
          ENTRY_WAITING: begin
            if (activate_onehot[i]) begin
              state_q[i] <= ENTRY_ACTIVE;
            end else if (park_onehot[i]) begin
              state_q[i] <= ENTRY_PARKED;
            end
          end
          ENTRY_PARKED: begin
            if (replay_onehot[i]) begin
              state_q[i] <= ENTRY_WAITING;
            end
          end
          ENTRY_ACTIVE: begin
            if (request_free_onehot[i]) begin
              state_q[i] <= ENTRY_FREE;
            end
          end
        endcase

        if (park_onehot[i]) begin
          park_bi_q[i] <= update.park_for_bi;
        end
        if (activate_onehot[i]) begin
          need_data_q[i] <= update.need_data;
          read_s3_q[i]   <= update.mem_read_s3;
        end
      end
      ready_q <= ready_d;
      bi_wait_q <= bi_wait_d;
      snp_busy_q <= snp_busy_d;
      mem_busy_q <= mem_busy_d;
      read_wanted_q <= read_wanted_d;
      data_ok_q <= data_ok_d;
      read_err_q <= read_err_d;
      rsp_taken_q <= rsp_taken_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < GENERAL; i++) begin
      if (alloc_onehot[i]) begin
        core_q[i]   <= pipe_trk_alloc.core;
        opcode_q[i] <= pipe_trk_alloc.opcode;
        id_q[i]     <= pipe_trk_alloc.id;
      end
      if (activate_onehot[i]) begin
        rsp_opcode_q[i] <= update.rsp_opcode;
      end
    end
  end

  // SNOOP ENGINE
  assign trk_snp_alloc_valid = update_activate || bi_clean_valid;
  assign trk_snp_alloc_entry = update_activate ? update.entry : bi_clean_entry;

  assign trk_snp_start_valid = request_snoop || bi_start_valid;
  always_comb begin
    if (request_snoop) begin
      trk_snp_start = '0;
      trk_snp_start.entry = update.entry;
      trk_snp_start.is_bi = 1'b0;
      trk_snp_start.line = update.line;
      trk_snp_start.opcode = update.snp_opcode;
      trk_snp_start.targets = update.snp_targets;
      trk_snp_start.owner_snooped = update.owner_snooped;
      trk_snp_start.owner = update.owner;
      trk_snp_start.want_data = update.need_data && !update.mem_read_s3;
    end else begin
      trk_snp_start = bi_start;
    end
  end

  // RELEASE NOTIFICATION
  assign trk_snp_relseen_entries = match_s4 & active_entries;
  assign trk_snp_relseen_valid = update_release && (trk_snp_relseen_entries != '0);
  assign trk_snp_relseen_core = update.rel_core;

  // DEFERRED MEMORY READ
  assign read_load = !read_valid_q || mem_trk_rd_ready;

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_read_oldest (
      .candidates(read_wanted_q),
      .older     (older),
      .oldest    (read_grant)
  );

  assign read_grant_index = encode(read_grant);
  assign read_grant_valid = (read_wanted_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read_load) begin
      read_valid_q <= read_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load && read_grant_valid) begin
      read_q.entry <= read_grant_index;
      read_q.line  <= entry_line[read_grant_index];
    end
  end

  assign trk_mem_rd_valid = read_valid_q;
  assign trk_mem_rd = read_q;

  // RESPONSE OFFER
  // The offer is chosen a cycle ahead from the cores that are free now, and the core just
  // served is left out because its buffer fills at the end of this cycle.
  assign core_free = rtr_trk_core_ready
                   & ~((rsp_valid_q ? core_vec_t'(1) : core_vec_t'(0)) << rsp_q.core);
  assign rsp_load = !rsp_valid_q || rtr_trk_rsp_ready;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      rsp_candidates[i] = request_active[i] && !snp_busy_q[i] && !mem_busy_q[i]
                       && !read_wanted_q[i] && (data_ok_q[i] || !need_data_q[i])
                       && !rsp_taken_q[i] && core_free[core_q[i]];
    end
  end

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_rsp_oldest (
      .candidates(rsp_candidates),
      .older     (older),
      .oldest    (rsp_grant)
  );

  assign rsp_grant_index = encode(rsp_grant);
  assign rsp_grant_valid = (rsp_candidates != '0);

  // The grant is one-hot, so the fields are gathered by AND-OR rather than by index.
  rtr_rsp_req_t rsp_grant_fields;

  always_comb begin
    logic [$bits(rsp_opcode_e)-1:0] opcode;
    rsp_grant_fields = '0;
    opcode = '0;
    for (int i = 0; i < GENERAL; i++) begin
      rsp_grant_fields.core |= core_q[i] & {CORE_W{rsp_grant[i]}};
      opcode |= rsp_opcode_q[i] & {$bits(rsp_opcode_e) {rsp_grant[i]}};
      rsp_grant_fields.id |= id_q[i] & {REQ_ID_W{rsp_grant[i]}};
      rsp_grant_fields.err |= read_err_q[i] && rsp_grant[i];
    end
    rsp_grant_fields.entry  = rsp_grant_index;
    rsp_grant_fields.opcode = rsp_opcode_e'(opcode);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else if (rsp_load) begin
      rsp_valid_q <= rsp_grant_valid;
      if (rsp_grant_valid) begin
        rsp_q <= rsp_grant_fields;
      end
    end
  end

  assign trk_rtr_rsp_valid = rsp_valid_q;
  assign trk_rtr_rsp = rsp_q;

  // STATUS
  assign trk_idle = (free_entries == '1) && (bi_active == '0);

endmodule
