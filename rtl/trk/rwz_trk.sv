// Transaction tracker of one bank.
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

    // TRAFFIC LANE
    input  logic         pipe_trk_search_valid_s1,
    input  trk_search_t  pipe_trk_search_s1,
    output logic         trk_pipe_hazard_s3,
    output logic         trk_pipe_bi_avail_s3,
    output llc_way_vec_t trk_pipe_llc_pinned_s3,
    output logic         trk_pipe_llc_active_s3,    // an ACTIVE entry holds the searched line
    output trk_idx_t     trk_pipe_bi_entry_s4,      // entry of the traffic BI born in this S4
    input  logic         pipe_trk_update_valid_s4,
    input  trk_update_t  pipe_trk_update_s4,

    // SECOND LANE
    input  logic         pipe_trk_search2_valid_s1,
    input  trk_search_t  pipe_trk_search2_s1,
    input  logic         pipe_trk_update2_valid_s4,
    input  trk_update_t  pipe_trk_update2_s4,
    output logic         trk_pipe_swp_bi_avail_s3,
    output llc_way_vec_t trk_pipe_llc_pinned2_s3,
    output logic         trk_pipe_llc_active2_s3,
    output trk_idx_t     trk_pipe_swp_bi_entry_s4,  // entry of the sweep BI born in this S4

    // SNOOP ENGINE
    output logic             trk_snp_alloc_valid,
    output trk_idx_t         trk_snp_alloc_entry,
    output logic             trk_snp_start_valid,
    output snp_start_t       trk_snp_start,
    output logic       [1:0] trk_snp_relseen_valid,
    output trk_vec_t   [1:0] trk_snp_relseen_entries,
    output core_idx_t  [1:0] trk_snp_relseen_core,
    input  logic             snp_trk_done_valid,
    input  snp_done_t        snp_trk_done,

    // MEMORY MASTER
    output logic               trk_mem_rd_valid,
    output mem_rd_req_t        trk_mem_rd,
    input  logic               mem_trk_rd_ready,
    input  logic               mem_trk_rd_done_valid,
    input  mem_rd_done_t       mem_trk_rd_done,
    input  logic               mem_trk_byp_wr_done_valid,
    input  trk_idx_t           mem_trk_byp_wr_done_entry,
    input  logic         [1:0] mem_trk_wb_kept_valid,
    input  wb_kept_t     [1:0] mem_trk_wb_kept,

    // LLC DATA UNIT
    output logic                           trk_llc_join_valid,
    output llc_data_join_t                 trk_llc_join,
    input  logic           [SUBARRAYS-1:0] llc_trk_rd_done_valid,
    input  llc_data_done_t [SUBARRAYS-1:0] llc_trk_rd_done,
    input  logic           [SUBARRAYS-1:0] llc_trk_wr_done_valid,
    input  llc_data_done_t [SUBARRAYS-1:0] llc_trk_wr_done,
    input  logic                           llc_trk_ldb_valid,      // hit line into its slot now
    input  trk_idx_t                       llc_trk_ldb_entry,
    input  logic                           llc_trk_ldb_err,

    // BYPASS
    output logic    trk_byp_wr_go_valid,
    output byp_go_t trk_byp_wr_go,

    // RESPONSE ROUTER
    output logic         trk_rtr_rsp_valid,
    output rtr_rsp_req_t trk_rtr_rsp,
    input  logic         rtr_trk_rsp_ready,
    input  core_vec_t    rtr_trk_core_ready,
    input  logic         rtr_trk_done_valid,
    input  trk_idx_t     rtr_trk_done_entry,

    // RECONFIGURATION
    input  logic              swp_trk_sweep_active,
    output logic              trk_swp_bi_free,       // room for a sweep BI, for the walker's revisits
    input  page_range_t [1:0] rcfg_trk_range,
    output logic              trk_rcfg_range_busy,
    output core_vec_t         trk_rcfg_req_cores,
    output core_vec_t         trk_rcfg_snp_cores
);

  localparam int unsigned GENERAL = TRK_GENERAL;
  localparam int unsigned RESERVED = TRK_BI_RESERVED;
  localparam int unsigned HOLDERS_W = 2;  // a request and a sweep BI of one line

  typedef logic [GENERAL-1:0] gen_vec_t;
  typedef logic [RESERVED-1:0] bi_vec_t;

  typedef enum logic [2:0] {
    ENTRY_FREE     = 3'd0,
    ENTRY_KEPT     = 3'd1,  // free, held for a sweep BI
    ENTRY_WAITING  = 3'd2,  // lookup in flight
    ENTRY_PARKED   = 3'd3,
    ENTRY_ACTIVE   = 3'd4,  // request or bypass piece
    ENTRY_SWEEP_BI = 3'd5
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

  // Set bits counted up to four by a tree of pairwise sums, each held at four.
  localparam int unsigned KEEP_COUNT_W = 3;
  localparam int unsigned COUNT_LEAVES = 1 << $clog2(GENERAL);

  function automatic logic [KEEP_COUNT_W-1:0] count_to_four(input gen_vec_t bits);
    logic [COUNT_LEAVES-1:0][KEEP_COUNT_W-1:0] sums;
    sums = '0;
    for (int i = 0; i < GENERAL; i++) begin
      sums[i] = KEEP_COUNT_W'(bits[i]);
    end
    for (int width = COUNT_LEAVES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        logic [KEEP_COUNT_W:0] pair;
        pair = {1'b0, sums[2*i]} + {1'b0, sums[2*i+1]};
        sums[i] = (pair > (KEEP_COUNT_W + 1)'(4)) ? KEEP_COUNT_W'(4) : pair[KEEP_COUNT_W-1:0];
      end
    end
    return sums[0];
  endfunction

  // Each bit looks at all bits below it at once, so the pick is a tree rather than a chain.
  function automatic gen_vec_t lowest(input gen_vec_t candidates);
    gen_vec_t pick;
    for (int i = 0; i < GENERAL; i++) begin
      pick[i] = candidates[i] && ((candidates & ((gen_vec_t'(1) << i) - gen_vec_t'(1))) == '0);
    end
    return pick;
  endfunction


  // GENERAL ENTRIES
  entry_state_e state_q[GENERAL];
  gen_vec_t ready_q;  // parked and queued for replay
  gen_vec_t bi_wait_q;  // waiting for a BI entry
  gen_vec_t snp_busy_q;
  gen_vec_t mem_busy_q;
  gen_vec_t read_wanted_q;  // deferred read not offered
  gen_vec_t data_ok_q;
  gen_vec_t need_data_q;
  gen_vec_t read_s3_q;
  gen_vec_t read_err_q;
  gen_vec_t rsp_taken_q;  // loaded into the response offer
  gen_vec_t byp_q;
  gen_vec_t byp_write_q;
  gen_vec_t merge_q;  // write piece that hit, completes on its merge
  gen_vec_t finished_q;  // complete, later op still running
  core_idx_t core_q[GENERAL];  // requester or sweep BI owner
  req_opcode_e opcode_q[GENERAL];
  req_id_t id_q[GENERAL];
  rsp_opcode_e rsp_opcode_q[GENERAL];
  byp_piece_idx_t piece_q[GENERAL];
  core_vec_t targets_q[GENERAL];

  gen_vec_t free_entries;
  gen_vec_t open_entries;  // free and not being admitted
  gen_vec_t kept_entries;
  gen_vec_t waiting_entries;
  gen_vec_t parked_entries;
  gen_vec_t request_active;  // ACTIVE requests and bypass pieces
  gen_vec_t sweep_bi_entries;
  trk_vec_t active_entries;
  trk_vec_t notify_entries;
  trk_vec_t freed_entries;
  bi_vec_t bi_active;

  // EVENTS
  // core taken from admission
  /* verilator lint_off UNUSEDSIGNAL */
  trk_update_t update;
  trk_update_t update2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_lookup;
  logic update_activate;
  logic update_park;
  logic request_activate;
  logic piece_activate;
  logic request_snoop;
  logic birth_valid;
  logic sweep_birth;
  logic [1:0] release_s4;
  logic admit_valid_q;
  trk_alloc_t admit_q;
  gen_vec_t alloc_onehot;
  gen_vec_t activate_onehot;
  gen_vec_t park_onehot;
  gen_vec_t replay_onehot;  // taken for replay last cycle
  gen_vec_t snoop_done_onehot;
  gen_vec_t read_done_onehot;
  gen_vec_t read_load_onehot;
  gen_vec_t rsp_load_onehot;

  // LLC LATER OPS AND PINS
  trk_vec_t snoop_done_all;
  trk_vec_t later_busy;
  // The pins and pending joins are read by the checker, and the reserved entries' bits of the
  // request flags are never set.
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t join_pending;
  trk_vec_t pinned;
  llc_way_idx_t pinned_way[TRK_ENTRIES];
  trk_vec_t owner_hit;
  trk_vec_t read_join_now;
  trk_vec_t later_done;
  /* verilator lint_on UNUSEDSIGNAL */
  gen_vec_t llc_read_onehot;
  gen_vec_t base_done;
  logic piece_write_activate;
  bi_vec_t bi_ended;

  // FREES AND SWEEP BIS
  gen_vec_t free_events;
  gen_vec_t finished_d;
  gen_vec_t free_onehot;
  logic free_valid;
  logic kept_want;
  gen_vec_t kept_pick;
  logic kept_release;
  logic kept_clean;
  trk_idx_t kept_entry;
  logic kept_ready;
  gen_vec_t sweep_empty_onehot;
  logic sweep_start_valid;
  snp_start_t sweep_start;

  // CAM AND AGE
  line_addr_t entry_line[TRK_ENTRIES];
  logic [GENERAL-1:0] older[GENERAL];
  logic [GENERAL-1:0] older_s3;
  logic note_s4;
  trk_vec_t match_s4;
  trk_vec_t match2_s4;
  trk_vec_t free_match;
  gen_vec_t bi_free_match;
  logic [GENERAL-1:0] birth_match[2];
  logic [HOLDERS_W-1:0] birth_holders[2];

  // RESERVED BI ENTRIES
  trk_idx_t birth_entry;
  bi_vec_t birth_onehot;
  bi_vec_t bi_free_clean;
  logic bi_available;
  line_addr_t bi_line[RESERVED];
  core_vec_t bi_targets[RESERVED];
  logic bi_clean_valid;
  trk_idx_t bi_clean_entry;
  logic bi_start_valid;
  snp_start_t bi_start;
  logic bi_free_valid;
  trk_idx_t bi_free_entry;

  // WAKE AND REPLAY
  gen_vec_t wake;

  // NEXT ENTRY STATE AND FLAGS
  entry_state_e state_d[GENERAL];
  gen_vec_t ready_d;
  gen_vec_t bi_wait_d;
  gen_vec_t snp_busy_d;
  gen_vec_t mem_busy_d;
  gen_vec_t read_wanted_d;
  gen_vec_t data_ok_d;
  gen_vec_t read_err_d;
  gen_vec_t rsp_taken_d;

  // STATE VECTORS
  // An entry taken for replay last cycle is still PARKED in its state and counts as waiting.
  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      free_entries[i] = (state_q[i] == ENTRY_FREE);
      kept_entries[i] = (state_q[i] == ENTRY_KEPT);
      waiting_entries[i] = (state_q[i] == ENTRY_WAITING)
                        || ((state_q[i] == ENTRY_PARKED) && replay_onehot[i]);
      parked_entries[i] = (state_q[i] == ENTRY_PARKED) && !replay_onehot[i];
      request_active[i] = (state_q[i] == ENTRY_ACTIVE);
      sweep_bi_entries[i] = (state_q[i] == ENTRY_SWEEP_BI);
    end
  end

  // KEPT FLAG
  // Whether an entry is KEPT is also held in a flop of its own, because the sweep birth and the
  // credit's want of a kept entry depend on it, and the credit leaves the bank through stage A.
  logic kept_any_q;
  logic kept_any_d;

  // An entry turns KEPT only by the kept pick, which is one of the open entries, and leaves KEPT by
  // a birth or a release. The flag is built from these alone, which keeps the free pick off it.
  assign kept_any_d = (kept_want && (open_entries != '0))
                   || ((kept_entries != '0) && !sweep_birth && !kept_release);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_any_q <= 1'b0;
    end else begin
      kept_any_q <= kept_any_d;
    end
  end

  assign active_entries = {bi_active, request_active | sweep_bi_entries};
  assign notify_entries = {bi_active, (request_active & ~byp_q) | sweep_bi_entries};
  assign freed_entries = {bi_free_valid ? bi_decode(bi_free_entry) : bi_vec_t'('0), free_onehot};

  // EVENTS
  assign update = pipe_trk_update_s4;
  assign update2 = pipe_trk_update2_s4;
  assign update_lookup = pipe_trk_update_valid_s4
                      && ((update.kind == OP_REQ) || (update.kind == OP_BYP));
  assign update_activate = update_lookup && !update.park;
  assign update_park = update_lookup && update.park;
  assign request_activate = update_activate && (update.kind == OP_REQ);
  assign piece_activate = update_activate && (update.kind == OP_BYP);
  assign request_snoop = request_activate && (update.snp_targets != '0);
  assign birth_valid = request_activate && update.bi_valid;
  // a birth with no kept entry is a pipeline fault, flagged by the checker, and writes nothing
  assign sweep_birth = pipe_trk_update2_valid_s4 && (update2.kind == OP_SWP) && update2.bi_valid
                    && kept_any_q;
  assign release_s4[0] = pipe_trk_update_valid_s4 && (update.kind == OP_REL);
  assign release_s4[1] = pipe_trk_update2_valid_s4 && (update2.kind == OP_REL);

  assign alloc_onehot = decode(admit_valid_q, admit_q.entry);
  assign activate_onehot = decode(update_activate, update.entry);
  assign park_onehot = decode(update_park, update.entry);
  assign snoop_done_onehot = decode(snp_trk_done_valid, snp_trk_done.entry);
  assign read_done_onehot = decode(mem_trk_rd_done_valid, mem_trk_rd_done.entry);
  assign snoop_done_all = snp_trk_done_valid ? (trk_vec_t'(1) << snp_trk_done.entry) : '0;
  assign piece_write_activate = piece_activate && ((activate_onehot & byp_write_q) != '0);
  // A hit line counts as in its slot from the cycle of the slot write, a cycle ahead of the data unit's
  // done, so that the response is picked in the next cycle. A bypass read that hit still completes on
  // the memory master's report, once its beats are sent.
  assign llc_read_onehot = decode(llc_trk_ldb_valid, llc_trk_ldb_entry) & ~byp_q;

  // ADMISSION
  // An admission from stage A is registered and written into the entry a cycle later, which keeps
  // the arbiter and stage A off the entry state. Its own S1 search and the line compares see the
  // write in that cycle. Until then the entry is left out of the credits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid_q <= 1'b0;
    end else begin
      admit_valid_q <= pipe_trk_alloc_valid;
    end
  end

  // loaded every cycle, so the late admission valid drives a single flop
  always_ff @(posedge clk) begin
    admit_q <= pipe_trk_alloc;
  end

  assign open_entries = free_entries & ~alloc_onehot;
  assign trk_pipe_alloc_entry = encode(lowest(open_entries));

  // CREDIT
  // Both counts are registered, because stage A's lane choice, and through it the release ready,
  // depends on the credit. They count next cycle's free entries, with and without the entry that
  // stage A admits now, and the late admission valid picks between them. The entry freed this cycle
  // comes from a long pick, so it is added as a count of one: frees go one per cycle, and a freed
  // entry is never among the free ones.
  // The kept pick and the admitted entry each take at most one entry out of the count, so the
  // entries are counted without them, up to four, and the late picks only step the count down.
  gen_vec_t keep_free;  // free now and next cycle unless picked, or kept and released
  logic [KEEP_COUNT_W-1:0] keep_count;
  logic kept_taken;  // the kept pick takes an entry
  logic admit_taken;  // the entry admitted now stays free otherwise
  logic [2:0] stay_free_least;  // bit k: k+1 or more entries stay free
  logic [1:0] stay_open_least;  // the same, without the entry admitted now
  logic credit_one_q;  // an open entry
  logic credit_two_q;  // two open entries

  assign keep_free   = (free_entries & ~alloc_onehot) | (kept_entries & {GENERAL{kept_release}});
  assign keep_count  = count_to_four(keep_free);
  assign kept_taken  = kept_want && (open_entries != '0);
  assign admit_taken = (keep_free & ~kept_pick & decode(1'b1, pipe_trk_alloc.entry)) != '0;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      stay_free_least[k] = keep_count >= KEEP_COUNT_W'(k + 1 + int'(kept_taken));
    end
    for (int k = 0; k < 2; k++) begin
      stay_open_least[k] = admit_taken ? stay_free_least[k+1] : stay_free_least[k];
    end
  end

  // every entry is free after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_one_q <= 1'b1;
      credit_two_q <= 1'b1;
    end else if (pipe_trk_alloc_valid) begin
      credit_one_q <= stay_open_least[0] || free_valid;
      credit_two_q <= stay_open_least[1] || (stay_open_least[0] && free_valid);
    end else begin
      credit_one_q <= stay_free_least[0] || free_valid;
      credit_two_q <= stay_free_least[1] || (stay_free_least[0] && free_valid);
    end
  end

  assign trk_pipe_credit = kept_want ? credit_two_q : credit_one_q;

  // FREE PICK AND THE ENTRY KEPT FOR SWEEP BIS
  // An entry with a later LLC op waits for that op's done before it frees, so no op of the slice
  // can run on its way after the pin ends.
  assign base_done = decode(
      rtr_trk_done_valid, rtr_trk_done_entry
  ) | (decode(
      mem_trk_byp_wr_done_valid, mem_trk_byp_wr_done_entry
  ) & ~merge_q) | (later_done[GENERAL-1:0] & merge_q) | (read_done_onehot & byp_q) |
      (snoop_done_onehot & sweep_bi_entries) | sweep_empty_onehot;

  assign free_events = (base_done | finished_q) & ~later_busy[GENERAL-1:0];
  assign finished_d = (base_done | finished_q) & later_busy[GENERAL-1:0];

  rwz_trk_free u_free (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_events     (free_events),
      .free_onehot     (free_onehot),
      .free_valid      (free_valid),
      .free_entries    (free_entries),
      .alloc_onehot    (alloc_onehot),
      .kept_entries    (kept_entries),
      .kept_any        (kept_any_q),
      .sweep_bi_entries(sweep_bi_entries),
      .sweep_active    (swp_trk_sweep_active),
      .sweep_birth     (sweep_birth),
      .clean_port_idle (!request_activate && !bi_clean_valid),
      .sweep_pass_s1   (pipe_trk_search2_valid_s1 && (pipe_trk_search2_s1.kind == OP_SWP)),
      .kept_want       (kept_want),
      .kept_pick       (kept_pick),
      .kept_release    (kept_release),
      .kept_clean      (kept_clean),
      .kept_entry      (kept_entry),
      .kept_ready      (kept_ready),
      .swp_bi_avail_s3 (trk_pipe_swp_bi_avail_s3),
      .swp_bi_free     (trk_swp_bi_free)
  );

  // CAM
  rwz_trk_cam u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (admit_valid_q),
      .alloc_entry     (admit_q.entry),
      .alloc_line      (admit_q.line),
      .birth_valid     ({sweep_birth, birth_valid}),
      .birth_entry     ({kept_entry, birth_entry}),
      .birth_line      ({update2.bi_line, update.bi_line}),
      .entry_line      (entry_line),
      .active_entries  (active_entries),
      .pending_entries (waiting_entries | parked_entries),
      .older           (older),
      .freed_entries   (freed_entries),
      .free_onehot     (free_onehot),
      .free_valid      (free_valid),
      .bi_free_valid   (bi_free_valid),
      .bi_free_entry   (bi_free_entry),
      .search_valid_s1 (pipe_trk_search_valid_s1),
      .search_s1       (pipe_trk_search_s1),
      .hazard_s3       (trk_pipe_hazard_s3),
      .active_s3       (trk_pipe_llc_active_s3),
      .active2_s3      (trk_pipe_llc_active2_s3),
      .older_s3        (older_s3),
      .note_s4         (note_s4),
      .match_s4        (match_s4),
      .search2_valid_s1(pipe_trk_search2_valid_s1),
      .search2_s1      (pipe_trk_search2_s1),
      .match2_s4       (match2_s4),
      .free_match      (free_match),
      .bi_free_match   (bi_free_match),
      .birth_match     (birth_match)
  );

  rwz_trk_age #(
      .ENTRIES(GENERAL)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(admit_valid_q),
      .alloc_entry(admit_q.entry),
      .older      (older)
  );

  // BI ORDER PER LINE
  // A new BI waits for every request and sweep BI that holds its line at birth, so a core never
  // has two snoops of one line outstanding. A clean or a core-scoped sweep leaves its line in the
  // filter, where a victim choice can find it while the sweep BI still snoops. Each free of the
  // line counts one off, and no new holder of the line can appear behind a BI.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      birth_holders[b] = HOLDERS_W'((birth_match[b] & request_active) != '0)
                     + HOLDERS_W'((birth_match[b] & sweep_bi_entries) != '0);
    end
  end

  // RESERVED BI ENTRIES
  always_comb begin
    for (int i = 0; i < RESERVED; i++) begin
      bi_line[i] = entry_line[GENERAL+i];
    end
  end

  rwz_trk_bi #(
      .HOLDERS_W(HOLDERS_W)
  ) u_bi (
      .clk          (clk),
      .rst_n        (rst_n),
      .birth_valid  (birth_valid),
      .birth_holders(birth_holders[0]),
      .birth_targets(update.bi_targets),
      .birth_owned  (update.bi_owned),
      .birth_owner  (update.bi_owner),
      .birth_opcode (update.bi_snp_opcode),
      .birth_keep   (update.llc.bi_pin),
      .birth_entry  (birth_entry),
      .birth_onehot (birth_onehot),
      .free_clean   (bi_free_clean),
      .bi_line      (bi_line),
      .unblock      (free_match[TRK_ENTRIES-1:GENERAL]),
      .alloc_busy   (request_activate),
      .start_busy   (request_snoop),
      .clean_valid  (bi_clean_valid),
      .clean_entry  (bi_clean_entry),
      .start_valid  (bi_start_valid),
      .start        (bi_start),
      .done_valid   (snp_trk_done_valid),
      .done_entry   (snp_trk_done.entry),
      .ended        (bi_ended),
      .later_busy   (later_busy[TRK_ENTRIES-1:GENERAL]),
      .active       (bi_active),
      .targets      (bi_targets),
      .free_valid   (bi_free_valid),
      .free_entry   (bi_free_entry)
  );

  assign trk_pipe_bi_entry_s4 = birth_entry;
  assign trk_pipe_swp_bi_entry_s4 = kept_entry;

  // BI entries go out in age order, so a lookup gets one only when no older entry is in line.
  assign bi_available = (bi_free_clean & ~birth_onehot) != '0;

  always_comb begin
    logic older_waiter;
    older_waiter = (bi_wait_d & older_s3) != '0;
    trk_pipe_bi_avail_s3 = bi_available && !older_waiter;
  end

  // SWEEP BIS
  rwz_trk_sweep_bi #(
      .HOLDERS_W(HOLDERS_W)
  ) u_sweep_bi (
      .clk          (clk),
      .rst_n        (rst_n),
      .birth_valid  (sweep_birth),
      .birth_onehot (kept_entries),
      .birth_holders(birth_holders[1]),
      .birth_owned  (update2.bi_owned),
      .birth_opcode (update2.bi_snp_opcode),
      .birth_keep   (update2.llc.bi_pin),
      .sweep_bi     (sweep_bi_entries),
      .unblock      (free_match[GENERAL-1:0]),
      .entry_line   (entry_line),
      .targets      (targets_q),
      .owner        (core_q),
      .start_busy   (request_snoop || bi_start_valid),
      .start_valid  (sweep_start_valid),
      .start        (sweep_start),
      .empty_onehot (sweep_empty_onehot)
  );

  // WAKE AND REPLAY
  rwz_trk_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .parked       (parked_entries),
      .ready        (ready_q),
      .older        (older),
      .free_match   (free_match[GENERAL-1:0]),
      .bi_free_match(bi_free_match),
      .bi_wait      (bi_wait_q),
      .bi_available (bi_available),
      .wake         (wake),
      .entry_line   (entry_line),
      .core         (core_q),
      .opcode       (opcode_q),
      .id           (id_q),
      .byp          (byp_q),
      .byp_write    (byp_write_q),
      .piece        (piece_q),
      .replay_valid (trk_pipe_replay_valid),
      .replay       (trk_pipe_replay),
      .replay_ready (pipe_trk_replay_ready),
      .replay_onehot(replay_onehot)
  );

  // ENTRY STATE
  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      state_d[i] = state_q[i];
      case (state_q[i])
        ENTRY_FREE: begin
          if (alloc_onehot[i]) begin
            state_d[i] = ENTRY_WAITING;
          end else if (kept_pick[i]) begin
            state_d[i] = ENTRY_KEPT;
          end
        end
        ENTRY_KEPT: begin
          if (sweep_birth) begin
            state_d[i] = ENTRY_SWEEP_BI;
          end else if (kept_release) begin
            state_d[i] = ENTRY_FREE;
          end
        end
        ENTRY_WAITING: begin
          if (activate_onehot[i]) begin
            state_d[i] = ENTRY_ACTIVE;
          end else if (park_onehot[i]) begin
            state_d[i] = ENTRY_PARKED;
          end
        end
        ENTRY_PARKED: begin
          if (replay_onehot[i]) begin
            state_d[i] = ENTRY_WAITING;
          end
        end
        ENTRY_ACTIVE, ENTRY_SWEEP_BI: begin
          if (free_onehot[i]) begin
            state_d[i] = ENTRY_FREE;
          end
        end
        default: begin
          state_d[i] = ENTRY_FREE;
        end
      endcase
    end
  end

  // ENTRY FLAGS
  always_comb begin
    ready_d = (park_onehot & {GENERAL{note_s4}})
            | (parked_entries & ~replay_onehot & (ready_q | wake));
    // any park records whether it was for want of a BI entry, so only such entries stay in line
    bi_wait_d = (bi_wait_q & ~activate_onehot & ~park_onehot)
              | (park_onehot & {GENERAL{update.park_for_bi}});

    snp_busy_d = snp_busy_q & ~snoop_done_onehot;
    // an owner that hit in the slice and answers without data is read from its way
    mem_busy_d = (mem_busy_q | read_load_onehot | read_join_now[GENERAL-1:0])
               & ~read_done_onehot & ~llc_read_onehot;
    data_ok_d = data_ok_q | read_done_onehot | llc_read_onehot
              | (snoop_done_onehot & {GENERAL{snp_trk_done.data_in_slot}});
    read_wanted_d = (read_wanted_q
                  | (snoop_done_onehot & request_active & need_data_q & ~read_s3_q
                     & ~owner_hit[GENERAL-1:0] & {GENERAL{!snp_trk_done.data_in_slot}}))
                  & ~read_load_onehot;
    read_err_d = read_err_q | (read_done_onehot & {GENERAL{mem_trk_rd_done.err}})
               | (llc_read_onehot & {GENERAL{llc_trk_ldb_err}});
    rsp_taken_d = rsp_taken_q | rsp_load_onehot;

    // a lookup that proceeds starts its completion afresh
    for (int i = 0; i < GENERAL; i++) begin
      if (activate_onehot[i]) begin
        snp_busy_d[i] = request_activate && (update.snp_targets != '0);
        mem_busy_d[i] = update.mem_read_s3 || update.llc.read_hit;
        data_ok_d[i]  = 1'b0;
        if (piece_activate) begin
          read_wanted_d[i] = !byp_write_q[i] && !update.mem_read_s3 && !update.llc.read_hit;
        end else begin
          read_wanted_d[i] = update.need_data && !update.mem_read_s3 && !update.llc.read_hit
                          && (update.snp_targets == '0);
        end
        read_err_d[i]  = 1'b0;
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
      snp_busy_q <= '0;
      mem_busy_q <= '0;
      read_wanted_q <= '0;
      data_ok_q <= '0;
      need_data_q <= '0;
      read_s3_q <= '0;
      read_err_q <= '0;
      rsp_taken_q <= '0;
      byp_q <= '0;
      byp_write_q <= '0;
      merge_q <= '0;
      finished_q <= '0;
    end else begin
      for (int i = 0; i < GENERAL; i++) begin
        state_q[i] <= state_d[i];
        if (alloc_onehot[i]) begin
          byp_q[i] <= admit_q.byp;
          byp_write_q[i] <= admit_q.byp && admit_q.byp_write;
        end else if (kept_pick[i]) begin
          byp_q[i] <= 1'b0;
          byp_write_q[i] <= 1'b0;
        end
        if (activate_onehot[i]) begin
          need_data_q[i] <= update.need_data && request_activate;
          read_s3_q[i]   <= update.mem_read_s3 || update.llc.read_hit;
          merge_q[i]     <= piece_write_activate && update.llc.pin;
        end else if (sweep_birth && kept_entries[i]) begin
          merge_q[i] <= 1'b0;
        end
      end
      finished_q <= finished_d;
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
        core_q[i]   <= admit_q.core;
        opcode_q[i] <= admit_q.opcode;
        id_q[i]     <= admit_q.id;
        piece_q[i]  <= admit_q.piece;
      end else if (sweep_birth && kept_entries[i]) begin
        core_q[i] <= update2.bi_owner;
      end
      if (activate_onehot[i]) begin
        rsp_opcode_q[i] <= update.rsp_opcode;
        targets_q[i] <= request_activate ? update.snp_targets : core_vec_t'('0);
      end else if (sweep_birth && kept_entries[i]) begin
        targets_q[i] <= update2.bi_targets;
      end
    end
  end

  // SNOOP ENGINE
  // The alloc port clears an entry's snoop state. A request takes it when it activates, and a
  // BI entry is cleared before it is handed out, in a cycle where the port is idle.
  assign trk_snp_alloc_valid = request_activate || bi_clean_valid || kept_clean;
  always_comb begin
    if (request_activate) begin
      trk_snp_alloc_entry = update.entry;
    end else if (bi_clean_valid) begin
      trk_snp_alloc_entry = bi_clean_entry;
    end else begin
      trk_snp_alloc_entry = kept_entry;
    end
  end

  assign trk_snp_start_valid = request_snoop || bi_start_valid || sweep_start_valid;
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
      trk_snp_start.want_data = update.need_data && !update.mem_read_s3 && !update.llc.read_hit;
      trk_snp_start.llc_keep = update.llc.pin && !update.llc.fill;
    end else if (bi_start_valid) begin
      trk_snp_start = bi_start;
    end else begin
      trk_snp_start = sweep_start;
    end
  end

  // RELEASE NOTIFICATION, one per lane
  assign trk_snp_relseen_entries[0] = match_s4 & notify_entries;
  assign trk_snp_relseen_entries[1] = match2_s4 & notify_entries;
  assign trk_snp_relseen_valid[0] = release_s4[0] && (trk_snp_relseen_entries[0] != '0);
  assign trk_snp_relseen_valid[1] = release_s4[1] && (trk_snp_relseen_entries[1] != '0);
  assign trk_snp_relseen_core[0] = update.rel_core;
  assign trk_snp_relseen_core[1] = update2.rel_core;

  // BYPASS WRITE GO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_byp_wr_go_valid <= 1'b0;
    end else begin
      trk_byp_wr_go_valid <= piece_write_activate;
    end
  end

  always_ff @(posedge clk) begin
    if (piece_activate) begin
      byp_piece_idx_t piece;
      piece = '0;
      for (int i = 0; i < GENERAL; i++) begin
        piece |= piece_q[i] & {BYP_PIECE_W{activate_onehot[i]}};
      end
      trk_byp_wr_go.piece <= piece;
      trk_byp_wr_go.entry <= update.entry;
      trk_byp_wr_go.llc_keep <= update.llc.pin;
    end
  end

  // LLC PINS
  rwz_trk_pins u_pins (
      .clk(clk),
      .rst_n(rst_n),
      .pin_valid({
        sweep_birth && update2.llc.bi_pin,
        birth_valid && update.llc.bi_pin,
        update_activate && update.llc.pin
      }),
      .pin_entry({kept_entry, birth_entry, update.entry}),
      .pin_line({update2.bi_line, update.bi_line, update.line}),
      .pin_way({update2.llc.bi_way, update.llc.bi_way, update.llc.way}),
      .freed_entries(freed_entries),
      .entry_line(entry_line),
      .pinned(pinned),
      .pinned_way(pinned_way),
      .search_valid_s1({pipe_trk_search2_valid_s1, pipe_trk_search_valid_s1}),
      .search_s1({pipe_trk_search2_s1, pipe_trk_search_s1}),
      .pinned_s3({trk_pipe_llc_pinned2_s3, trk_pipe_llc_pinned_s3})
  );

  // LLC LATER OPS
  rwz_trk_llc u_llc (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    ({sweep_birth, birth_valid, update_activate}),
      .start_entry    ({kept_entry, birth_entry, update.entry}),
      .start_later    (update.llc.later),
      .start_fill     (update.llc.fill),
      .start_merge    (piece_write_activate && update.llc.pin),
      .start_need_data(update.need_data && request_activate),
      .start_bi_keep  ({update2.llc.bi_pin, update.llc.bi_pin}),
      .snoop_end      ({bi_ended, snoop_done_onehot | sweep_empty_onehot}),
      .snoop_data     (snoop_done_all & {TRK_ENTRIES{snp_trk_done.data_in_slot}}),
      .snoop_dirty    (snoop_done_all & {TRK_ENTRIES{snp_trk_done.dirty}}),
      .kept_valid     (mem_trk_wb_kept_valid),
      .kept           (mem_trk_wb_kept),
      .join_valid     (trk_llc_join_valid),
      .join_op        (trk_llc_join),
      .rd_done_valid  (llc_trk_rd_done_valid),
      .rd_done        (llc_trk_rd_done),
      .wr_done_valid  (llc_trk_wr_done_valid),
      .wr_done        (llc_trk_wr_done),
      .freed_entries  (freed_entries),
      .later_busy     (later_busy),
      .join_pending   (join_pending),
      .owner_hit      (owner_hit),
      .read_join_now  (read_join_now),
      .later_done     (later_done)
  );

  // RESPONSE OFFER AND DEFERRED READS
  gen_vec_t rsp_ready;
  assign rsp_ready = request_active & ~byp_q & ~snp_busy_q & ~mem_busy_q & ~read_wanted_q
                   & (data_ok_q | ~need_data_q) & ~rsp_taken_q;

  rwz_trk_offer u_offer (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_ready       (rsp_ready),
      .read_wanted     (read_wanted_q),
      .older           (older),
      .entry_line      (entry_line),
      .core            (core_q),
      .rsp_opcode      (rsp_opcode_q),
      .id              (id_q),
      .read_err        (read_err_q),
      .byp             (byp_q),
      .piece           (piece_q),
      .mem_rd_valid    (trk_mem_rd_valid),
      .mem_rd          (trk_mem_rd),
      .mem_rd_ready    (mem_trk_rd_ready),
      .read_load_onehot(read_load_onehot),
      .rsp_valid       (trk_rtr_rsp_valid),
      .rsp             (trk_rtr_rsp),
      .rtr_rsp_ready   (rtr_trk_rsp_ready),
      .rtr_core_ready  (rtr_trk_core_ready),
      .rsp_load_onehot (rsp_load_onehot)
  );

  // RECONFIGURATION STATUS
  trk_vec_t write_entries;
  core_vec_t snooped[TRK_ENTRIES];
  gen_vec_t status_request;
  core_idx_t status_core[GENERAL];

  // The status compares an admission's page from stage A's own offer, a cycle before the entry is
  // written, so an admitted entry shows in the status as early as it did before the admission
  // register. Its stale in-range bit is not counted meanwhile, since the entry is still free.
  assign write_entries = {
    birth_valid ? birth_onehot : bi_vec_t'('0), sweep_birth ? kept_entries : gen_vec_t'('0)
  };

  assign status_request = ((waiting_entries | parked_entries | request_active) & ~byp_q)
                        | (alloc_onehot & ~{GENERAL{admit_q.byp}});

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      status_core[i] = alloc_onehot[i] ? admit_q.core : core_q[i];
    end
  end

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      snooped[i] = targets_q[i] & {NUM_CORES{(request_active[i] && snp_busy_q[i])
                                               || sweep_bi_entries[i]}};
    end
    for (int i = 0; i < RESERVED; i++) begin
      snooped[GENERAL+i] = bi_targets[i];
    end
  end

  rwz_trk_status u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (pipe_trk_alloc_valid),
      .alloc_entry        (pipe_trk_alloc.entry),
      .alloc_line         (pipe_trk_alloc.line),
      .birth_valid        ({sweep_birth, birth_valid}),
      .birth_entry        ({kept_entry, birth_entry}),
      .birth_line         ({update2.bi_line, update.bi_line}),
      .entry_line         (entry_line),
      .write_entries      (write_entries),
      .live               ({bi_active, ~(free_entries | kept_entries)}),
      .request            (status_request),
      .core               (status_core),
      .snooped            (snooped),
      .sweep_bi           (sweep_bi_entries != '0),
      .rcfg_trk_range     (rcfg_trk_range),
      .trk_rcfg_range_busy(trk_rcfg_range_busy),
      .trk_rcfg_req_cores (trk_rcfg_req_cores),
      .trk_rcfg_snp_cores (trk_rcfg_snp_cores)
  );

endmodule
