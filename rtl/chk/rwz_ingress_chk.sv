// Assertions on the ingress.
module rwz_ingress_chk
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic swp_ing_init_done,

    // PORTS
    input logic [NUM_CORES-1:0] node_core_req_ready,
    input logic [NUM_CORES-1:0] node_core_rel_ready,
    input logic [NUM_CORES-1:0] node_core_srsp_ready,

    input logic       [NUM_BANKS-1:0] byp_ing_piece_valid,
    input byp_piece_t [NUM_BANKS-1:0] byp_ing_piece,
    input logic       [NUM_BANKS-1:0] ing_byp_piece_ready,

    input core_vec_t         rcfg_ing_req_close,
    input core_vec_t         rcfg_ing_drain_prio,
    input page_range_t [1:0] rcfg_ing_hold,
    input core_vec_t         ing_rcfg_queued_cores,

    input core_vec_t ing_rtr_rel_accept,
    input core_vec_t rtr_ing_relcomp_space,

    input logic      [NUM_BANKS-1:0] ing_pipe_req_valid,
    input ing_req_t  [NUM_BANKS-1:0] ing_pipe_req,
    input logic      [NUM_BANKS-1:0] pipe_ing_req_ready,
    input logic      [NUM_BANKS-1:0] ing_pipe_rel_valid,
    input ing_rel_t  [NUM_BANKS-1:0] ing_pipe_rel,
    input logic      [NUM_BANKS-1:0] pipe_ing_rel_ready,
    input logic      [NUM_BANKS-1:0] ing_mem_wb_valid,
    input wb_beat_t  [NUM_BANKS-1:0] ing_mem_wb,
    input logic      [NUM_BANKS-1:0] mem_ing_wb_ready,
    input logic      [NUM_BANKS-1:0] ing_snp_srsp_valid,
    input ing_srsp_t [NUM_BANKS-1:0] ing_snp_srsp,
    input logic      [NUM_BANKS-1:0] snp_ing_srsp_ready,

    // INTERNAL
    input logic       [NUM_CORES-1:0][NUM_BANKS-1:0] req_push,
    input logic       [NUM_CORES-1:0][NUM_BANKS-1:0] req_pop,
    input logic       [NUM_CORES-1:0][NUM_BANKS-1:0] req_room,
    input logic       [NUM_CORES-1:0][NUM_BANKS-1:0] req_room_kept,
    input logic       [NUM_CORES-1:0][NUM_BANKS-1:0] req_head_valid,
    input logic       [NUM_CORES-1:0][NUM_BANKS-1:0] req_head_held,
    input logic       [NUM_CORES-1:0]                req_ready_q,
    input logic       [NUM_CORES-1:0]                rel_take,
    input logic       [NUM_CORES-1:0]                rel_room,
    input logic       [NUM_CORES-1:0]                rel_mid,
    input logic       [NUM_CORES-1:0]                srsp_take,
    input logic       [NUM_CORES-1:0]                srsp_pop,
    input logic       [NUM_CORES-1:0]                srsp_room,
    input logic       [NUM_CORES-1:0]                srsp_head_valid,
    input core_idx_t  [NUM_BANKS-1:0]                wb_core,
    input core_idx_t  [NUM_BANKS-1:0]                rel_core,
    input logic                                      err_backlog_over,
    input logic                                      ing_err_valid,
    // only class and count checked
    /* verilator lint_off UNUSEDSIGNAL */
    input err_event_t                                ing_err
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  // INIT GATE
  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!checks_on)
      !swp_ing_init_done |->
      (node_core_req_ready == '0) && (node_core_rel_ready == '0) && (node_core_srsp_ready == '0));

  // ALWAYS-SUNK CHANNELS
  // Both readies must equal a function of the init gate, the staging room and the router's
  // registered RelComp space alone, so no request term can reach them.
  a_rel_ready_staging_only :
  assert property (@(posedge clk) disable iff (!checks_on)
      node_core_rel_ready ==
      ({NUM_CORES{swp_ing_init_done}} & rel_room & (rel_mid | rtr_ing_relcomp_space)));

  a_rel_accept_first_transfer :
  assert property (@(posedge clk) disable iff (!checks_on) ing_rtr_rel_accept == (rel_take & ~rel_mid));

  a_srsp_ready_staging_only :
  assert property (@(posedge clk) disable iff (!checks_on)
      node_core_srsp_ready == ({NUM_CORES{swp_ing_init_done}} & srsp_room));

  // STAGING OVERFLOW AND UNDERFLOW
  a_rel_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) (rel_take & ~rel_room) == '0);

  a_srsp_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) (srsp_take & ~srsp_room) == '0);

  a_srsp_no_underflow :
  assert property (@(posedge clk) disable iff (!checks_on) (srsp_pop & ~srsp_head_valid) == '0);

  // REQUEST QUEUES
  // REQ ready is a flop, set only when both bank queues of the core have room in this cycle and
  // the core was neither closed nor before init in the last cycle, so no offered payload reaches it.
  a_req_ready_registered :
  assert property (@(posedge clk) disable iff (!checks_on) node_core_req_ready == req_ready_q);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_req_ready_room :
    assert property (@(posedge clk) disable iff (!checks_on) node_core_req_ready[c] |-> $past(
        swp_ing_init_done && !rcfg_ing_req_close[c] && (req_room_kept[c] == '1)
    ) && (req_room[c] == '1));

    a_req_queued_seen :
    assert property (@(posedge clk) disable iff (!checks_on)
        (req_head_valid[c] != '0) |-> ing_rcfg_queued_cores[c]);

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      a_req_no_overflow :
      assert property (@(posedge clk) disable iff (!checks_on) req_push[c][b] |-> req_room[c][b]);

      a_req_no_underflow :
      assert property (@(posedge clk) disable iff (!checks_on) req_pop[c][b] |-> req_head_valid[c][b]);

      a_req_held_not_granted :
      assert property (@(posedge clk) disable iff (!checks_on) req_pop[c][b] |-> !req_head_held[c][b]);
    end
  end

  // RANGE HOLD
  // A request whose page lay in a range valid in the cycle before is never granted.
  function automatic logic page_held(input page_t page, input page_range_t [1:0] ranges);
    page_held = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (ranges[r].valid && (page >= ranges[r].base) && (page <= ranges[r].limit)) begin
        page_held = 1'b1;
      end
    end
  endfunction

  page_range_t [1:0] hold_q;
  core_vec_t prio_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      prio_q <= '0;
    end else begin
      hold_q <= rcfg_ing_hold;
      prio_q <= rcfg_ing_drain_prio;
    end
  end

  a_req_close :
  assert property (@(posedge clk) disable iff (!checks_on) (node_core_req_ready & $past(
      rcfg_ing_req_close
  )) == '0);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_range
    a_hold_range :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_req_valid[b] && pipe_ing_req_ready[b] && !ing_pipe_req[b].byp |->
        !page_held(
        ing_pipe_req[b].line[LINE_ADDR_W-1-:PAGE_W], hold_q
    ));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_CORES-1:0] heads;
    logic [NUM_CORES-1:0] helds;
    logic [NUM_CORES-1:0] pops;

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
      assign heads[c] = req_head_valid[c][b];
      assign helds[c] = req_head_held[c][b];
      assign pops[c]  = req_pop[c][b];
    end

    a_req_offer_any_head :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_req_valid[b] == ((heads & ~helds) != '0 || byp_ing_piece_valid[b]));

    a_req_offer_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_req_valid[b] |->
        (ing_pipe_req[b].line[LINE_BANK_LSB+:BANK_W] == BANK_W'(b)) &&
        (ing_pipe_req[b].byp || heads[ing_pipe_req[b].core]));

    // DRAIN PRIORITY
    a_req_drain_prio :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_req_valid[b] && ((heads & ~helds & prio_q) != '0) |->
        !ing_pipe_req[b].byp && prio_q[ing_pipe_req[b].core]);

    // BYPASS PIECES
    a_piece_ready_granted :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_byp_piece_ready[b] == (ing_pipe_req_valid[b] && ing_pipe_req[b].byp && pipe_ing_req_ready[b]));

    a_piece_fields :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_req_valid[b] && ing_pipe_req[b].byp |->
        byp_ing_piece_valid[b] && (ing_pipe_req[b].line == byp_ing_piece[b].line) &&
        (ing_pipe_req[b].piece == byp_ing_piece[b].piece) &&
        (ing_pipe_req[b].byp_write == byp_ing_piece[b].write) && (ing_pipe_req[b].core == '0) &&
        (ing_pipe_req[b].id == '0));

    a_core_fields :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_req_valid[b] && !ing_pipe_req[b].byp |->
        !ing_pipe_req[b].byp_write && (ing_pipe_req[b].piece == '0));

    // Fairness: a waiting piece is passed over by at most NUM_CORES core grants, unless a
    // prioritised core drains.
    logic [$clog2(NUM_CORES+2)-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!byp_ing_piece_valid[b] || ing_byp_piece_ready[b] || (prio_q != '0)) begin
        passed_q <= '0;
      end else if (ing_pipe_req_valid[b] && pipe_ing_req_ready[b]) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_piece_not_starved :
    assert property (@(posedge clk) disable iff (!checks_on) 32'(passed_q) <= NUM_CORES);

    a_req_one_pop :
    assert property (@(posedge clk) disable iff (!checks_on) $onehot0(
        pops
    ) &&
        ((pops != '0) == (ing_pipe_req_valid[b] && pipe_ing_req_ready[b] && !ing_pipe_req[b].byp)));
  end

  // HANDSHAKE STABILITY
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hold
    a_wb_stable :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_mem_wb_valid[b] && !mem_ing_wb_ready[b] |=>
        ing_mem_wb_valid[b] && $stable(
        ing_mem_wb[b]
    ));

    a_srsp_stable :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_snp_srsp_valid[b] && !snp_ing_srsp_ready[b] |=>
        ing_snp_srsp_valid[b] && $stable(
        ing_snp_srsp[b]
    ));

    a_rel_stable :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_rel_valid[b] && !pipe_ing_rel_ready[b] |=>
        ing_pipe_rel_valid[b] && $stable(
        ing_pipe_rel[b]
    ));
  end

  // WRITEBACK DATA AHEAD OF THE RELEASE
  logic [NUM_CORES-1:0] wb_written_q;
  logic [NUM_BANKS-1:0] wb_mid_q;
  core_idx_t [NUM_BANKS-1:0] wb_mid_core_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_written_q <= '0;
      wb_mid_q <= '0;
      wb_mid_core_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ing_mem_wb_valid[b] && mem_ing_wb_ready[b]) begin
          wb_mid_q[b] <= !ing_mem_wb[b].last;
          wb_mid_core_q[b] <= wb_core[b];
          if (ing_mem_wb[b].last) begin
            wb_written_q[wb_core[b]] <= 1'b1;
          end
        end
        if (ing_pipe_rel_valid[b] && pipe_ing_rel_ready[b]) begin
          wb_written_q[ing_pipe_rel[b].core] <= 1'b0;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rel
    a_rel_core :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_rel_valid[b] |->
        (ing_pipe_rel[b].core == rel_core[b]) &&
        (ing_pipe_rel[b].line[LINE_BANK_LSB+:BANK_W] == BANK_W'(b)));

    a_rel_after_data :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_pipe_rel_valid[b] |->
        (wb_written_q[ing_pipe_rel[b].core] == (ing_pipe_rel[b].opcode == REL_WRITE_BACK)));

    a_wb_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_mem_wb_valid[b] |-> ing_mem_wb[b].line[LINE_BANK_LSB+:BANK_W] == BANK_W'(b));

    a_wb_beats_together :
    assert property (@(posedge clk) disable iff (!checks_on)
        wb_mid_q[b] |-> ing_mem_wb_valid[b] && ing_mem_wb[b].last && (wb_core[b] == wb_mid_core_q[b]));
  end

  // SNOOP RESPONSES
  logic [NUM_BANKS-1:0] srsp_mid_q;
  core_idx_t [NUM_BANKS-1:0] srsp_mid_core_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_mid_q <= '0;
      srsp_mid_core_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ing_snp_srsp_valid[b] && snp_ing_srsp_ready[b]) begin
          srsp_mid_q[b] <= !ing_snp_srsp[b].srsp.last;
          srsp_mid_core_q[b] <= ing_snp_srsp[b].core;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_srsp
    a_srsp_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_snp_srsp_valid[b] |-> ing_snp_srsp[b].srsp.tag[SNP_TAG_W-1-:BANK_W] == BANK_W'(b));

    a_srsp_beats_together :
    assert property (@(posedge clk) disable iff (!checks_on)
        srsp_mid_q[b] |->
        ing_snp_srsp_valid[b] && ing_snp_srsp[b].srsp.last &&
        (ing_snp_srsp[b].core == srsp_mid_core_q[b]));
  end

  // PROTOCOL ERROR COUNT
  a_err_backlog_fits :
  assert property (@(posedge clk) disable iff (!checks_on) !err_backlog_over);

  a_err_report :
  assert property (@(posedge clk) disable iff (!checks_on)
      ing_err_valid |-> (ing_err.cls == ERR_PROTOCOL) && (ing_err.count != '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule
