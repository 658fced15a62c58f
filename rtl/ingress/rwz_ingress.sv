// Ingress of the core ports.
module rwz_ingress
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic swp_ing_init_done,

    // CORE PORTS
    input  logic       [NUM_CORES-1:0] core_node_req_valid,
    output logic       [NUM_CORES-1:0] node_core_req_ready,
    input  core_req_t  [NUM_CORES-1:0] core_node_req,
    input  logic       [NUM_CORES-1:0] core_node_rel_valid,
    output logic       [NUM_CORES-1:0] node_core_rel_ready,
    input  core_rel_t  [NUM_CORES-1:0] core_node_rel,
    input  logic       [NUM_CORES-1:0] core_node_srsp_valid,
    output logic       [NUM_CORES-1:0] node_core_srsp_ready,
    input  core_srsp_t [NUM_CORES-1:0] core_node_srsp,

    // BYPASS PIECES, the seventeenth requester of each bank arbiter
    input  logic       [NUM_BANKS-1:0] byp_ing_piece_valid,
    input  byp_piece_t [NUM_BANKS-1:0] byp_ing_piece,
    output logic       [NUM_BANKS-1:0] ing_byp_piece_ready,

    // RECONFIGURATION
    input  core_vec_t         rcfg_ing_req_close,
    input  core_vec_t         rcfg_ing_drain_prio,
    input  page_range_t [1:0] rcfg_ing_hold,
    output core_vec_t         ing_rcfg_queued_cores,

    // REQUESTS TO STAGE A, one arbiter per bank
    output logic     [NUM_BANKS-1:0] ing_pipe_req_valid,
    output ing_req_t [NUM_BANKS-1:0] ing_pipe_req,
    input  logic     [NUM_BANKS-1:0] pipe_ing_req_ready,

    // RELEASES TO STAGE A, offered only once their data sits in the writeback buffer
    output logic     [NUM_BANKS-1:0] ing_pipe_rel_valid,
    output ing_rel_t [NUM_BANKS-1:0] ing_pipe_rel,
    input  logic     [NUM_BANKS-1:0] pipe_ing_rel_ready,

    // RELCOMP SPACE IN THE ROUTER
    output core_vec_t ing_rtr_rel_accept,     // release header taken
    input  core_vec_t rtr_ing_relcomp_space,
    input  core_vec_t rtr_ing_rel_over,       // release over the limit

    // WRITEBACK DATA TO THE MEMORY MASTERS
    output logic     [NUM_BANKS-1:0] ing_mem_wb_valid,
    output wb_beat_t [NUM_BANKS-1:0] ing_mem_wb,
    input  logic     [NUM_BANKS-1:0] mem_ing_wb_ready,
    input  wb_slot_t [NUM_BANKS-1:0] mem_ing_wb_slot,   // slot of a beat 0 taken in this cycle

    // SNOOP RESPONSES TO THE SNOOP ENGINES, routed by tag
    output logic      [NUM_BANKS-1:0] ing_snp_srsp_valid,
    output ing_srsp_t [NUM_BANKS-1:0] ing_snp_srsp,
    input  logic      [NUM_BANKS-1:0] snp_ing_srsp_ready,

    // ERRORS
    output logic       ing_err_valid,
    output err_event_t ing_err
);

  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned SRSP_OUT_DEPTH = 2;
  localparam int unsigned WB_OUT_DEPTH = 2;
  localparam int unsigned ERR_SOURCES = 2 * NUM_CORES;
  localparam int unsigned ERR_SRC_W = $clog2(ERR_SOURCES);
  localparam int unsigned ERR_EVENTS = 3 * NUM_CORES;  // release beat, release limit, answer beat
  localparam int unsigned ERR_RAISED_W = $clog2(ERR_EVENTS + 1);
  localparam int unsigned ERR_BACKLOG_W = 8;
  localparam logic [ERR_COUNT_W-1:0] ERR_REPORT_MAX = '1;

  logic ports_open;

  assign ports_open = swp_ing_init_done;

  // RECONFIGURATION LEVELS
  core_vec_t drain_prio_q;
  logic      hold_active;

  assign hold_active = rcfg_ing_hold[0].valid || rcfg_ing_hold[1].valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_prio_q <= '0;
    end else begin
      drain_prio_q <= rcfg_ing_drain_prio;
    end
  end

  // REQUEST QUEUES
  // REQ ready is a flop. It is set only when both bank queues of the core will have room, because
  // the bank of the next request is not known when ready is decided. The pop of the same cycle is
  // not counted, so a full queue reopens REQ ready two cycles after its head is granted.
  logic      [NUM_CORES-1:0]                req_ready_q;
  logic      [NUM_CORES-1:0][   BANK_W-1:0] req_bank;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] req_push;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] req_pop;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] req_room;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] req_room_kept;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] req_head_valid;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] req_head_held;
  core_req_t [NUM_CORES-1:0][NUM_BANKS-1:0] req_head;

  assign node_core_req_ready = req_ready_q;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_req_core
    assign req_bank[c] = core_node_req[c].addr[LINE_BANK_LSB+:BANK_W];

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign req_push[c][b] = core_node_req_valid[c] && req_ready_q[c] &&
          (req_bank[c] == BANK_W'(b));

      rwz_ing_req_queue #(
          .DEPTH(REQ_DEPTH)
      ) u_queue (
          .clk        (clk),
          .rst_n      (rst_n),
          .push       (req_push[c][b]),
          .push_data  (core_node_req[c]),
          .pop        (req_pop[c][b]),
          .room       (req_room[c][b]),
          .room_kept  (req_room_kept[c][b]),
          .head_valid (req_head_valid[c][b]),
          .head       (req_head[c][b]),
          .hold_range (rcfg_ing_hold),
          .hold_active(hold_active),
          .head_held  (req_head_held[c][b])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        req_ready_q[c] <= ports_open && !rcfg_ing_req_close[c] && (req_room_kept[c] == '1);
      end
    end
  end

  // REQUEST ARBITERS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_req_arb
    logic      [NUM_CORES-1:0] bid;
    core_req_t [NUM_CORES-1:0] head;
    logic      [NUM_CORES-1:0] pop;

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_bid
      assign bid[c] = req_head_valid[c][b] && !req_head_held[c][b];
      assign head[c] = req_head[c][b];
      assign req_pop[c][b] = pop[c];
    end

    rwz_ing_req_arb u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .core_bid   (bid),
        .core_prio  (drain_prio_q),
        .core_head  (head),
        .core_pop   (pop),
        .piece_valid(byp_ing_piece_valid[b]),
        .piece      (byp_ing_piece[b]),
        .piece_ready(ing_byp_piece_ready[b]),
        .req_valid  (ing_pipe_req_valid[b]),
        .req        (ing_pipe_req[b]),
        .req_ready  (pipe_ing_req_ready[b])
    );
  end

  // QUEUED CORES
  // A request granted in the last two cycles still counts, which covers the cycles before the
  // tracker's registered status shows its entry. A grant needs a queued head, so a head now or in
  // the last cycle, or a push now, gives the same set without waiting for stage A's late pop.
  core_vec_t queued_now;
  core_vec_t queued_q;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      queued_now[c] = (req_head_valid[c] != '0) || (req_push[c] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      ing_rcfg_queued_cores <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        queued_q[c] <= (req_head_valid[c] != '0);
      end
      ing_rcfg_queued_cores <= queued_now | queued_q;
    end
  end

  // RELEASE STAGING
  logic       [NUM_CORES-1:0]             rel_take;
  logic       [NUM_CORES-1:0]             rel_room;
  logic       [NUM_CORES-1:0]             rel_mid;
  logic       [NUM_CORES-1:0]             rel_wb_valid;
  wb_beat_t   [NUM_CORES-1:0]             rel_wb_beat;
  logic       [NUM_CORES-1:0]             rel_wb_taken;
  logic       [NUM_CORES-1:0]             rel_wb_landed;
  logic       [NUM_CORES-1:0]             rel_wb_slot_valid;
  wb_slot_t   [NUM_CORES-1:0]             rel_wb_slot;
  logic       [NUM_CORES-1:0]             rel_offer_valid;
  ing_rel_t   [NUM_CORES-1:0]             rel_offer;
  logic       [NUM_CORES-1:0]             rel_taken;
  logic       [NUM_CORES-1:0][BANK_W-1:0] rel_bank;
  logic       [NUM_CORES-1:0]             rel_err;
  line_addr_t [NUM_CORES-1:0]             rel_err_line;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_rel_core
    // a new release also waits for RelComp space, and beat 1 of a WriteBack never waits
    assign node_core_rel_ready[c] = ports_open && rel_room[c] &&
        (rel_mid[c] || rtr_ing_relcomp_space[c]);
    assign rel_take[c] = core_node_rel_valid[c] && node_core_rel_ready[c];
    assign ing_rtr_rel_accept[c] = rel_take[c] && !rel_mid[c];

    rwz_ing_rel_stage #(
        .CORE(core_idx_t'(c))
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .core_rel_take(rel_take[c]),
        .core_rel     (core_node_rel[c]),
        .rel_room     (rel_room[c]),
        .rel_mid      (rel_mid[c]),
        .wb_valid     (rel_wb_valid[c]),
        .wb_beat      (rel_wb_beat[c]),
        .wb_taken     (rel_wb_taken[c]),
        .wb_landed    (rel_wb_landed[c]),
        .wb_slot_valid(rel_wb_slot_valid[c]),
        .wb_slot      (rel_wb_slot[c]),
        .rel_valid    (rel_offer_valid[c]),
        .rel          (rel_offer[c]),
        .rel_taken    (rel_taken[c]),
        .bank         (rel_bank[c]),
        .err_valid    (rel_err[c]),
        .err_line     (rel_err_line[c])
    );
  end

  // WRITEBACK WRITERS AND RELEASE OFFERS
  // Writeback beats leave through a two-entry queue per bank, like snoop answers, so the writeback
  // buffer's line compare starts from a flop. A release is offered once its beat 1 has left the
  // queue, so its data is in the buffer before its lookup.
  typedef struct packed {
    core_idx_t core;
    wb_beat_t  beat;
  } wb_item_t;

  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] wb_bid;
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] wb_grant;
  logic      [NUM_BANKS-1:0]                wb_grant_valid;
  core_idx_t [NUM_BANKS-1:0]                wb_grant_core;
  wb_beat_t  [NUM_BANKS-1:0]                wb_offer;
  logic      [NUM_BANKS-1:0]                wb_out_room;
  logic      [NUM_BANKS-1:0]                wb_pushed;
  logic      [NUM_BANKS-1:0]                wb_taken;
  wb_item_t  [NUM_BANKS-1:0]                wb_head;
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] rel_bid;
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] rel_grant;
  core_idx_t [NUM_BANKS-1:0]                wb_core;
  // release winner, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  core_idx_t [NUM_BANKS-1:0]                rel_core;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_BANKS-1:0]                rel_moved;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rel_bank
    for (genvar c = 0; c < NUM_CORES; c++) begin : g_bid
      assign wb_bid[b][c]  = rel_wb_valid[c] && (rel_bank[c] == BANK_W'(b));
      assign rel_bid[b][c] = rel_offer_valid[c] && (rel_bank[c] == BANK_W'(b));
    end

    assign wb_pushed[b] = wb_grant_valid[b] && wb_out_room[b];
    assign wb_taken[b]  = ing_mem_wb_valid[b] && mem_ing_wb_ready[b];
    assign rel_moved[b] = ing_pipe_rel_valid[b] && pipe_ing_rel_ready[b];

    rwz_ing_hold_arb #(
        .N(NUM_CORES)
    ) u_wb_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (wb_bid[b]),
        .taken      (wb_pushed[b]),
        .taken_last (wb_offer[b].last),
        .grant      (wb_grant[b]),
        .grant_idx  (wb_grant_core[b]),
        .grant_valid(wb_grant_valid[b])
    );

    // registered state only
    /* verilator lint_off UNUSEDSIGNAL */
    logic out_room_next;
    logic out_any_next;
    /* verilator lint_on UNUSEDSIGNAL */

    // entries behind head unused
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_shift_queue #(
        .WIDTH($bits(wb_item_t)),
        .DEPTH(WB_OUT_DEPTH)
    ) u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (wb_pushed[b]),
        .push_data ({wb_grant_core[b], wb_offer[b]}),
        .pop       (wb_taken[b]),
        .room      (wb_out_room[b]),
        .room_next (out_room_next),
        .any_next  (out_any_next),
        .head_valid(ing_mem_wb_valid[b]),
        .head      (wb_head[b]),
        .held      (),
        .items     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign ing_mem_wb[b] = wb_head[b].beat;
    assign wb_core[b] = wb_head[b].core;

    rwz_ing_hold_arb #(
        .N(NUM_CORES)
    ) u_rel_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (rel_bid[b]),
        .taken      (rel_moved[b]),
        .taken_last (1'b1),
        .grant      (rel_grant[b]),
        .grant_idx  (rel_core[b]),
        .grant_valid(ing_pipe_rel_valid[b])
    );

    always_comb begin
      wb_offer[b]     = '0;
      ing_pipe_rel[b] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        wb_offer[b] |= {$bits(wb_beat_t) {wb_grant[b][c]}} & rel_wb_beat[c];
        ing_pipe_rel[b] |= {$bits(ing_rel_t) {rel_grant[b][c]}} & rel_offer[c];
      end
    end
  end

  always_comb begin
    rel_wb_taken      = '0;
    rel_wb_landed     = '0;
    rel_taken         = '0;
    rel_wb_slot_valid = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rel_wb_taken |= wb_grant[b] & {NUM_CORES{wb_pushed[b]}};
      rel_taken |= rel_grant[b] & {NUM_CORES{rel_moved[b]}};
      if (wb_taken[b] && ing_mem_wb[b].last) begin
        rel_wb_landed[wb_core[b]] = 1'b1;
      end
      if (wb_taken[b] && !ing_mem_wb[b].last) begin
        rel_wb_slot_valid[wb_core[b]] = 1'b1;
      end
    end
  end

  // A core has one release staged, so its WriteBack beats go to one bank at a time.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_rel_slot
    always_comb begin
      rel_wb_slot[c] = mem_ing_wb_slot[0];
      for (int b = 1; b < NUM_BANKS; b++) begin
        if (wb_taken[b] && (wb_core[b] == core_idx_t'(c))) begin
          rel_wb_slot[c] = mem_ing_wb_slot[b];
        end
      end
    end
  end

  // SNOOP-RESPONSE STAGING
  logic       [NUM_CORES-1:0]             srsp_take;
  logic       [NUM_CORES-1:0]             srsp_room;
  logic       [NUM_CORES-1:0]             srsp_head_valid;
  core_srsp_t [NUM_CORES-1:0]             srsp_head;
  logic       [NUM_CORES-1:0][BANK_W-1:0] srsp_bank;
  logic       [NUM_CORES-1:0]             srsp_pop;
  logic       [NUM_CORES-1:0]             srsp_err;
  snp_tag_t   [NUM_CORES-1:0]             srsp_err_tag;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_srsp_core
    assign node_core_srsp_ready[c] = ports_open && srsp_room[c];
    assign srsp_take[c] = core_node_srsp_valid[c] && node_core_srsp_ready[c];
    assign srsp_bank[c] = srsp_head[c].tag[SNP_TAG_W-1-:BANK_W];

    rwz_ing_srsp_stage u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .core_srsp_take(srsp_take[c]),
        .core_srsp     (core_node_srsp[c]),
        .srsp_room     (srsp_room[c]),
        .head_valid    (srsp_head_valid[c]),
        .head          (srsp_head[c]),
        .head_taken    (srsp_pop[c]),
        .err_valid     (srsp_err[c]),
        .err_tag       (srsp_err_tag[c])
    );
  end

  // SNOOP-RESPONSE ROUTING
  // Each bank's winner goes through a two-entry output queue, so the snoop engine starts from a
  // flop and its ready reaches only that queue. The queue takes a beat while it has a free entry
  // by its registered state, and beat 1 of an answer is always in it by the cycle after beat 0 leaves.
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] srsp_bid;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] srsp_grant;
  logic       [NUM_BANKS-1:0]                srsp_grant_valid;
  core_idx_t  [NUM_BANKS-1:0]                srsp_core;
  logic       [NUM_BANKS-1:0]                srsp_moved;
  core_srsp_t [NUM_BANKS-1:0]                srsp_offer;
  logic       [NUM_BANKS-1:0]                srsp_out_room;
  logic       [NUM_BANKS-1:0]                srsp_out_pop;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_srsp_bank
    // registered state only
    /* verilator lint_off UNUSEDSIGNAL */
    logic out_room_next;
    logic out_any_next;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_bid
      assign srsp_bid[b][c] = srsp_head_valid[c] && (srsp_bank[c] == BANK_W'(b));
    end

    assign srsp_moved[b]   = srsp_grant_valid[b] && srsp_out_room[b];
    assign srsp_out_pop[b] = ing_snp_srsp_valid[b] && snp_ing_srsp_ready[b];

    rwz_ing_hold_arb #(
        .N(NUM_CORES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (srsp_bid[b]),
        .taken      (srsp_moved[b]),
        .taken_last (srsp_offer[b].last),
        .grant      (srsp_grant[b]),
        .grant_idx  (srsp_core[b]),
        .grant_valid(srsp_grant_valid[b])
    );

    always_comb begin
      srsp_offer[b] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        srsp_offer[b] |= {$bits(core_srsp_t) {srsp_grant[b][c]}} & srsp_head[c];
      end
    end

    // entries behind head unused
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_shift_queue #(
        .WIDTH($bits(ing_srsp_t)),
        .DEPTH(SRSP_OUT_DEPTH)
    ) u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (srsp_moved[b]),
        .push_data ({srsp_core[b], srsp_offer[b]}),
        .pop       (srsp_out_pop[b]),
        .room      (srsp_out_room[b]),
        .room_next (out_room_next),
        .any_next  (out_any_next),
        .head_valid(ing_snp_srsp_valid[b]),
        .head      (ing_snp_srsp[b]),
        .held      (),
        .items     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_comb begin
    srsp_pop = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      srsp_pop |= srsp_grant[b] & {NUM_CORES{srsp_moved[b]}};
    end
  end

  // PROTOCOL ERROR LOG
  // Every error enters a backlog count, and each report takes up to the largest count that one
  // report can carry. The reports also carry fields. Each core has one pending release error and
  // one pending snoop-response error, and a later error of a pending source is counted but keeps the
  // first one's fields. A release beyond the limit is logged at the router's report, a cycle after
  // its first transfer, while the staging still holds its line.
  logic       [ERR_SOURCES-1:0]             err_raise;
  logic       [ERR_SOURCES-1:0]             err_pending_q;
  logic       [ERR_SOURCES-1:0]             err_pick;
  logic       [ERR_SOURCES-1:0]             err_capture;
  logic       [  ERR_SRC_W-1:0]             err_pick_idx;
  logic                                     err_any;
  logic       [ERR_SOURCES-1:0][BANK_W-1:0] err_bank_q;
  line_addr_t [ERR_SOURCES-1:0]             err_line_q;
  logic       [ERR_SOURCES-1:0][BANK_W-1:0] err_bank_d;
  line_addr_t [ERR_SOURCES-1:0]             err_line_d;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_err_src
    assign err_raise[c] = rel_err[c] || rtr_ing_rel_over[c];
    assign err_bank_d[c] = rel_err_line[c][LINE_BANK_LSB+:BANK_W];
    assign err_line_d[c] = rel_err_line[c];
    assign err_raise[NUM_CORES+c] = srsp_err[c];
    assign err_bank_d[NUM_CORES+c] = srsp_err_tag[c][SNP_TAG_W-1-:BANK_W];
    assign err_line_d[NUM_CORES+c] = '0;
  end

  // ERROR COUNT
  // A release can raise two errors in one cycle, a bad beat 1 and the router's limit report of that
  // release. Releases and snoop answers leave toward the banks at one per bank and cycle, and a
  // release raises at most three errors, so over time no more than eight errors arrive per cycle
  // and the backlog stays far below its limit.
  logic [   ERR_EVENTS-1:0] err_event;
  logic [ ERR_RAISED_W-1:0] err_raised;
  logic [ERR_BACKLOG_W-1:0] err_backlog_q;
  logic [  ERR_BACKLOG_W:0] err_backlog_d;
  logic                     err_backlog_over;  // read by the checker
  logic                     err_report;
  logic [  ERR_COUNT_W-1:0] err_report_count;

  assign err_event = {srsp_err, rtr_ing_rel_over, rel_err};

  always_comb begin
    err_raised = '0;
    for (int e = 0; e < ERR_EVENTS; e++) begin
      err_raised = err_raised + ERR_RAISED_W'(err_event[e]);
    end
  end

  assign err_report = (err_backlog_q != '0);
  assign err_report_count = (err_backlog_q > ERR_BACKLOG_W'(ERR_REPORT_MAX)) ? ERR_REPORT_MAX :
      ERR_COUNT_W'(err_backlog_q);

  assign err_backlog_d = {1'b0, err_backlog_q} - (ERR_BACKLOG_W + 1)'(err_report_count) +
      (ERR_BACKLOG_W + 1)'(err_raised);
  assign err_backlog_over = err_backlog_d[ERR_BACKLOG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_backlog_q <= '0;
    end else begin
      err_backlog_q <= err_backlog_d[ERR_BACKLOG_W-1:0];
    end
  end

  // ERROR FIELDS
  // A source picked while the backlog is empty was already counted by an earlier report.
  rwz_rr_arb #(
      .N(ERR_SOURCES)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (err_pending_q),
      .advance    (1'b1),
      .grant      (err_pick),
      .grant_idx  (err_pick_idx),
      .grant_valid(err_any)
  );

  assign err_capture = err_raise & (~err_pending_q | err_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending_q <= '0;
    end else begin
      err_pending_q <= (err_pending_q & ~err_pick) | err_raise;
    end
  end

  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err_hold
    always_ff @(posedge clk) begin
      if (err_capture[s]) begin
        err_bank_q[s] <= err_bank_d[s];
        err_line_q[s] <= err_line_d[s];
      end
    end
  end

  // REPORT
  // A report with no source pending keeps the fields of the one before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_err_valid <= 1'b0;
      ing_err <= '0;
    end else begin
      ing_err_valid <= err_report;
      if (err_report) begin
        ing_err.cls   <= ERR_PROTOCOL;
        ing_err.count <= err_report_count;
      end
      if (err_report && err_any) begin
        ing_err.bank <= err_bank_q[err_pick_idx];
        ing_err.line <= err_line_q[err_pick_idx];
        ing_err.core <= core_idx_t'(err_pick_idx[CORE_W-1:0]);
      end
    end
  end

endmodule
