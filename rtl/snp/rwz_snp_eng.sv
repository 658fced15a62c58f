// Snoop engine of one bank.
module rwz_snp_eng
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // TRACKER
    input  logic             trk_snp_alloc_valid,
    input  trk_idx_t         trk_snp_alloc_entry,
    input  logic             trk_snp_start_valid,
    input  snp_start_t       trk_snp_start,
    input  logic       [1:0] trk_snp_relseen_valid,
    input  trk_vec_t   [1:0] trk_snp_relseen_entries,
    input  core_idx_t  [1:0] trk_snp_relseen_core,
    output logic             snp_trk_done_valid,
    output snp_done_t        snp_trk_done,

    // SNP OFFERS, one per core, merged with the other bank by the router
    output logic      [NUM_CORES-1:0] snp_rtr_snp_valid,
    output core_snp_t [NUM_CORES-1:0] snp_rtr_snp,
    input  logic      [NUM_CORES-1:0] rtr_snp_snp_ready,

    // SNOOP RESPONSES
    input  logic      ing_snp_srsp_valid,
    input  ing_srsp_t ing_snp_srsp,
    output logic      snp_ing_srsp_ready,

    // DATA
    output logic     snp_mem_ldb_valid,
    output ldb_wr_t  snp_mem_ldb,
    output logic     snp_mem_wb_valid,
    output wb_beat_t snp_mem_wb,
    input  logic     mem_snp_wb_ready,

    // ERRORS
    output logic       snp_err_valid,
    output err_event_t snp_err
);

  localparam int unsigned WB_QUEUE_DEPTH = 2;

  typedef struct packed {
    trk_idx_t entry;
    wb_beat_t beat;
  } wb_item_t;

  logic wb_room;

  // TRACKER INPUT STAGE
  logic alloc_valid_q;
  trk_idx_t alloc_entry_q;
  logic start_valid_q;
  snp_start_t start_q;
  logic [1:0] relseen_valid_q;
  trk_vec_t [1:0] relseen_entries_q;
  core_idx_t [1:0] relseen_core_q;

  // ENTRY STATE
  trk_vec_t active_q;  // started, done not yet reported
  core_vec_t [TRK_ENTRIES-1:0] send_q;  // targets not yet on offer
  core_vec_t [TRK_ENTRIES-1:0] expect_q;  // responses still to come
  core_vec_t [TRK_ENTRIES-1:0] answerable_q;  // snoop sent, answer owed
  core_vec_t [TRK_ENTRIES-1:0] relseen_q;
  trk_vec_t wait_release_q;  // pending answer before release
  trk_vec_t data_in_slot_q;
  trk_vec_t dirty_q;

  // fields of active entries
  line_addr_t [TRK_ENTRIES-1:0] line_q;
  snp_opcode_e [TRK_ENTRIES-1:0] opcode_q;
  trk_vec_t owner_snooped_q;
  core_idx_t [TRK_ENTRIES-1:0] owner_q;
  trk_vec_t want_data_q;
  trk_vec_t llc_keep_q;  // dirty data kept for the slice

  // alloc and start per entry
  trk_vec_t entry_alloc;
  trk_vec_t entry_start;

  // TRACKER INPUTS
  // Alloc, start and release-seen are registered together, so their order is kept and the tracker's
  // late selects reach only these flops, not the per-entry state. Payloads are taken in every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q   <= 1'b0;
      start_valid_q   <= 1'b0;
      relseen_valid_q <= '0;
    end else begin
      alloc_valid_q   <= trk_snp_alloc_valid;
      start_valid_q   <= trk_snp_start_valid;
      relseen_valid_q <= trk_snp_relseen_valid;
    end
  end

  always_ff @(posedge clk) begin
    alloc_entry_q     <= trk_snp_alloc_entry;
    start_q           <= trk_snp_start;
    relseen_entries_q <= trk_snp_relseen_entries;
    relseen_core_q    <= trk_snp_relseen_core;
  end

  // SEND
  core_vec_t [TRK_ENTRIES-1:0] send_taken;
  core_vec_t [TRK_ENTRIES-1:0] send_done;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_send
    trk_vec_t send_pending;
    trk_vec_t taken;
    trk_vec_t delivered;

    for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_column
      assign send_pending[e]  = send_q[e][c];
      assign send_taken[e][c] = taken[e];
      assign send_done[e][c]  = delivered[e];
    end

    rwz_snp_send #(
        .BANK(BANK)
    ) u_send (
        .clk         (clk),
        .rst_n       (rst_n),
        .send_pending(send_pending),
        .entry_line  (line_q),
        .entry_opcode(opcode_q),
        .send_taken  (taken),
        .send_done   (delivered),
        .snp_valid   (snp_rtr_snp_valid[c]),
        .snp         (snp_rtr_snp[c]),
        .snp_ready   (rtr_snp_snp_ready[c])
    );
  end

  // RESPONSE DECODE
  trk_idx_t   srsp_entry;
  core_idx_t  srsp_core;
  srsp_kind_e srsp_kind;
  logic       srsp_bank_match;
  logic       srsp_expected;
  logic       srsp_data;
  logic       srsp_to_slot;
  logic       srsp_to_wb;
  logic       srsp_take;
  logic       srsp_end;
  logic       srsp_owner;
  logic       srsp_wait;
  logic       beat_q;  // next beat of the answer
  logic       beat_expected_q;

  assign srsp_entry = ing_snp_srsp.srsp.tag[TRK_W-1:0];
  assign srsp_core = ing_snp_srsp.core;
  assign srsp_kind = ing_snp_srsp.srsp.kind;
  assign srsp_bank_match = (ing_snp_srsp.srsp.tag[SNP_TAG_W-1-:BANK_W] == BANK);
  // An answer counts only after its snoop was delivered, so an early one cannot end the entry.
  // The verdict of beat 0 holds for beat 1, because a delivery in between must not split it.
  assign srsp_expected = beat_q ? beat_expected_q :
      (srsp_bank_match && answerable_q[srsp_entry][srsp_core]);
  assign srsp_data = (srsp_kind == SRSP_DATA_SHARED) || (srsp_kind == SRSP_DATA_INVALID);
  assign srsp_to_slot = srsp_expected && srsp_data && want_data_q[srsp_entry];
  assign srsp_to_wb = srsp_expected && srsp_data && ing_snp_srsp.srsp.dirty;
  assign srsp_owner = owner_snooped_q[srsp_entry] && (owner_q[srsp_entry] == srsp_core);
  assign srsp_wait = srsp_owner && (srsp_kind == SRSP_RELEASE_PENDING) &&
      !relseen_q[srsp_entry][srsp_core];

  // Ready is the registered room of the dirty-beat queue, or a clean beat, so the answer decode never
  // reaches the port. A dirty beat that goes to no sink also waits for room, which the queue regains
  // without waiting on requests.
  assign snp_ing_srsp_ready = wb_room || !ing_snp_srsp.srsp.dirty;
  assign srsp_take = ing_snp_srsp_valid && snp_ing_srsp_ready;
  assign srsp_end = srsp_take && ing_snp_srsp.srsp.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q          <= 1'b0;
      beat_expected_q <= 1'b0;
    end else if (srsp_take) begin
      beat_q          <= !ing_snp_srsp.srsp.last;
      beat_expected_q <= srsp_expected;
    end
  end

  // DATA SINKS
  // Both leave from flops. The line-data write goes a cycle after the answer, well ahead of the done
  // report. Dirty beats wait in a two-entry queue whose registered room gates the answer, so the
  // writeback buffer's ready never reaches the snoop-response path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_mem_ldb_valid <= 1'b0;
    end else begin
      snp_mem_ldb_valid <= srsp_take && srsp_to_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (srsp_take && srsp_to_slot) begin
      snp_mem_ldb.entry <= srsp_entry;
      snp_mem_ldb.beat  <= beat_q;
      snp_mem_ldb.data  <= ing_snp_srsp.srsp.data;
    end
  end

  wb_item_t                      wb_push_item;
  wb_item_t                      wb_head;
  // head entry read by checker
  /* verilator lint_off UNUSEDSIGNAL */
  trk_idx_t                      wb_head_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          wb_push;
  logic                          wb_pop;
  logic                          wb_head_valid;
  trk_vec_t                      wb_busy;  // dirty beats still queued
  logic     [WB_QUEUE_DEPTH-1:0] wb_held;
  wb_item_t [WB_QUEUE_DEPTH-1:0] wb_items;

  assign wb_push = srsp_take && srsp_to_wb;
  assign wb_push_item = '{
          entry: srsp_entry,
          beat: '{
              line: line_q[srsp_entry],
              entry: srsp_entry,
              llc_keep: llc_keep_q[srsp_entry],
              last: ing_snp_srsp.srsp.last,
              data: ing_snp_srsp.srsp.data
          }
      };
  assign wb_pop = wb_head_valid && mem_snp_wb_ready;

  // next-cycle room unused
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_shift_queue #(
      .WIDTH($bits(wb_item_t)),
      .DEPTH(WB_QUEUE_DEPTH)
  ) u_wb_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wb_push),
      .push_data (wb_push_item),
      .pop       (wb_pop),
      .room      (wb_room),
      .room_next (),
      .any_next  (),
      .head_valid(wb_head_valid),
      .head      (wb_head),
      .held      (wb_held),
      .items     (wb_items)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign snp_mem_wb_valid = wb_head_valid;
  assign snp_mem_wb = wb_head.beat;
  assign wb_head_entry = wb_head.entry;

  always_comb begin
    wb_busy = '0;
    for (int i = 0; i < WB_QUEUE_DEPTH; i++) begin
      wb_busy |= {TRK_ENTRIES{wb_held[i]}} & (trk_vec_t'(1) << wb_items[i].entry);
    end
  end

  // DONE PICK
  // The ready vector is registered so that the owner's release-seen lookup stays out of the pick,
  // which delays done by one cycle. Readiness never drops while an entry is active, so last cycle's
  // value still holds, and it is cleared for an entry that is picked, allocated or started.
  trk_vec_t done_ready;
  trk_vec_t done_ready_q;
  trk_vec_t done_grant;
  trk_idx_t done_entry;
  logic     done_any;

  always_comb begin
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      done_ready[e] = active_q[e] && (expect_q[e] == '0) && !wb_busy[e] &&
          !(wait_release_q[e] && !relseen_q[e][owner_q[e]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ready_q <= '0;
    end else begin
      done_ready_q <= done_ready & ~done_grant & ~entry_alloc & ~entry_start;
    end
  end

  // Round robin over groups of eight entries, then within the chosen group, as for the snoop sends.
  // A pick is always taken.
  rwz_group_rr_arb #(
      .N         (TRK_ENTRIES),
      .GROUP_SIZE(8)
  ) u_done_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_ready_q),
      .advance    (1'b1),
      .grant      (done_grant),
      .grant_idx  (done_entry),
      .grant_valid(done_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_done_valid <= 1'b0;
    end else begin
      snp_trk_done_valid <= done_any;
    end
  end

  // The flags are selected with the one-hot grant to keep the index encode off their path.
  always_ff @(posedge clk) begin
    if (done_any) begin
      snp_trk_done.entry        <= done_entry;
      snp_trk_done.data_in_slot <= |(data_in_slot_q & done_grant);
      snp_trk_done.dirty        <= |(dirty_q & done_grant);
    end
  end

  // ENTRY UPDATE
  always_comb begin
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      entry_alloc[e] = alloc_valid_q && (alloc_entry_q == TRK_W'(e));
      entry_start[e] = start_valid_q && (start_q.entry == TRK_W'(e));
    end
  end

  // Start follows alloc in the same cycle, and a release seen in the alloc cycle is kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= '0;
      send_q         <= '0;
      expect_q       <= '0;
      answerable_q   <= '0;
      relseen_q      <= '0;
      wait_release_q <= '0;
      data_in_slot_q <= '0;
      dirty_q        <= '0;
    end else begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        // sends and answers
        send_q[e] <= send_q[e] & ~send_taken[e];
        answerable_q[e] <= answerable_q[e] | send_done[e];
        if (srsp_end && srsp_expected && (srsp_entry == TRK_W'(e))) begin
          expect_q[e][srsp_core] <= 1'b0;
          answerable_q[e][srsp_core] <= 1'b0;
          if (srsp_to_slot) begin
            data_in_slot_q[e] <= 1'b1;
          end
          if (srsp_to_wb) begin
            dirty_q[e] <= 1'b1;
          end
          if (srsp_wait) begin
            wait_release_q[e] <= 1'b1;
          end
        end
        if (done_grant[e]) begin
          active_q[e] <= 1'b0;
        end

        // clear on alloc, load on start
        if (entry_alloc[e]) begin
          active_q[e]       <= 1'b0;
          send_q[e]         <= '0;
          expect_q[e]       <= '0;
          answerable_q[e]   <= '0;
          relseen_q[e]      <= '0;
          wait_release_q[e] <= 1'b0;
          data_in_slot_q[e] <= 1'b0;
          dirty_q[e]        <= 1'b0;
        end
        if (entry_start[e]) begin
          active_q[e]       <= 1'b1;
          send_q[e]         <= start_q.targets;
          expect_q[e]       <= start_q.targets;
          wait_release_q[e] <= 1'b0;
          data_in_slot_q[e] <= 1'b0;
          dirty_q[e]        <= 1'b0;
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (relseen_valid_q[lane] && relseen_entries_q[lane][e]) begin
            relseen_q[e][relseen_core_q[lane]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid_q) begin
      line_q[start_q.entry]          <= start_q.line;
      opcode_q[start_q.entry]        <= start_q.opcode;
      owner_snooped_q[start_q.entry] <= start_q.owner_snooped;
      owner_q[start_q.entry]         <= start_q.owner;
      want_data_q[start_q.entry]     <= start_q.want_data && !start_q.is_bi;
      llc_keep_q[start_q.entry]      <= start_q.llc_keep;
    end
  end

  // ERRORS
  // An unexpected answer is logged once, on its first beat, and all its beats are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_err_valid <= 1'b0;
    end else begin
      snp_err_valid <= srsp_take && !srsp_expected && !beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (srsp_take && !srsp_expected && !beat_q) begin
      snp_err.cls      <= ERR_PROTOCOL;
      snp_err.count    <= ERR_COUNT_W'(1);
      snp_err.bank     <= BANK;
      snp_err.line     <= active_q[srsp_entry] ? line_q[srsp_entry] : '0;
      snp_err.core     <= srsp_core;
      snp_err.way      <= '0;
      snp_err.syndrome <= '0;
    end
  end

endmodule
