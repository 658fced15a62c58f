// Checks of the reconfiguration engine's settled statuses.
module rwz_quiesce_chk
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // ASSERTION ARMING
  // The start state is random, so no assertion samples before the first reset.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned GENERAL = TRK_GENERAL;

  // COMMAND STATE
  core_vec_t         moving;
  page_range_t [1:0] held;
  logic              sweep_start;
  logic              swap;
  logic              copy;

  assign moving      = u_rcfg.moving_q;
  assign held        = u_rcfg.range_q;
  assign sweep_start = u_rcfg.rcfg_swp_start && (u_rcfg.cmd_q.op == CMD_MOVE);
  assign swap        = u_rcfg.rcfg_dec_swap_dmask;
  assign copy        = u_rcfg.rcfg_dec_win_copy_valid;

  function automatic logic in_held(input page_range_t [1:0] ranges, input page_t page);
    logic hit;
    hit = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (ranges[r].valid && (page >= ranges[r].base) && (page <= ranges[r].limit)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // REQUESTS OF EACH CORE
  // A request is counted from its ingress queue, through the arbiter offer, to the free of its
  // tracker entry.
  core_vec_t queued;
  core_vec_t offered;
  core_vec_t [NUM_BANKS-1:0] tracked;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      queued[c] = (u_ingress.req_head_valid[c] != '0);
    end
    offered = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (u_ingress.ing_pipe_req_valid[b] && !u_ingress.ing_pipe_req[b].byp) begin
        offered[u_ingress.ing_pipe_req[b].core] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_req
    logic [GENERAL-1:0] request;

    assign request = (g_bank[b].u_bank.u_trk.waiting_entries
                      | g_bank[b].u_bank.u_trk.parked_entries
                      | g_bank[b].u_bank.u_trk.request_active)
                   & ~g_bank[b].u_bank.u_trk.byp_q;

    always_comb begin
      tracked[b] = '0;
      for (int i = 0; i < GENERAL; i++) begin
        if (request[i]) begin
          tracked[b][g_bank[b].u_bank.u_trk.core_q[i]] = 1'b1;
        end
      end
    end
  end

  // REQUESTS IN ADMISSION
  // Stage A's offer and the tracker's admission register hold a request before its entry shows it.
  core_vec_t [NUM_BANKS-1:0] admitted;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_admit
    always_comb begin
      admitted[b] = '0;
      if (g_bank[b].u_bank.u_trk.pipe_trk_alloc_valid && !g_bank[b].u_bank.u_trk.pipe_trk_alloc.byp) begin
        admitted[b][g_bank[b].u_bank.u_trk.pipe_trk_alloc.core] = 1'b1;
      end
      if (g_bank[b].u_bank.u_trk.admit_valid_q && !g_bank[b].u_bank.u_trk.admit_q.byp) begin
        admitted[b][g_bank[b].u_bank.u_trk.admit_q.core] = 1'b1;
      end
    end
  end

  // SNOOPS TO EACH CORE
  // A snoop is outstanding from its start in the engine until its answer is counted there.
  core_vec_t [NUM_BANKS-1:0] snooped;
  core_vec_t                 snoop_offered;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_snp
    always_comb begin
      snooped[b] = '0;
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        snooped[b] |= g_bank[b].u_bank.u_snp_eng.send_q[e] | g_bank[b].u_bank.u_snp_eng.expect_q[e];
      end
      if (g_bank[b].u_bank.u_trk.trk_snp_start_valid) begin
        snooped[b] |= g_bank[b].u_bank.u_trk.trk_snp_start.targets;
      end
    end
  end

  always_comb begin
    snoop_offered = u_rsp_router.node_core_snp_valid;
    for (int b = 0; b < NUM_BANKS; b++) begin
      snoop_offered |= u_rsp_router.snp_rtr_snp_valid[b];
    end
  end

  // LIVE WORK IN THE HELD RANGES
  // The engine waits for the bursts of the named window only. A burst that another window serves
  // keeps being served across the change, and its pieces may hold entries in the held ranges, so
  // bypass pieces are left to the burst check.
  logic        [NUM_BANKS-1:0] range_entry;
  logic                        named_burst;
  window_idx_t                 named;

  assign named = u_rcfg.rcfg_dec_win_copy_idx;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_range
    logic [TRK_ENTRIES-1:0] live;

    assign live = {
      g_bank[b].u_bank.u_trk.bi_active,
      ~(g_bank[b].u_bank.u_trk.free_entries | g_bank[b].u_bank.u_trk.kept_entries
        | g_bank[b].u_bank.u_trk.byp_q)
    };

    always_comb begin
      range_entry[b] = 1'b0;
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        if (live[e] && in_held(held, g_bank[b].u_bank.u_trk.entry_line[e][LINE_ADDR_W-1-:PAGE_W])) begin
          range_entry[b] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    named_burst = 1'b0;
    for (int i = 0; i < BYP_BURSTS; i++) begin
      if (u_byp.u_wr.ring_valid_q[i] && u_byp.u_wr.ring_q[i].ok &&
          (u_byp.u_wr.ring_q[i].win == named)) begin
        named_burst = 1'b1;
      end
      if (u_byp.u_rd.ring_valid_q[i] && u_byp.u_rd.ring_q[i].ok &&
          (u_byp.u_rd.ring_q[i].win == named)) begin
        named_burst = 1'b1;
      end
    end
  end

  // MOVE SWEEP START
  a_sweep_start_no_queued :
  assert property (@(posedge clk) disable iff (!checks_on) sweep_start |-> (queued & moving) == '0);
  a_sweep_start_no_offer :
  assert property (@(posedge clk) disable iff (!checks_on) sweep_start |-> (offered & moving) == '0);
  a_sweep_start_no_entry :
  assert property (@(posedge clk) disable iff (!checks_on)
      sweep_start |-> ((tracked[0] | tracked[1]) & moving) == '0);

  // MOVE SWEEP AND SETTLE
  // The status is trusted after a run of idle cycles, so a request that slipped between the
  // statuses would show only later. Every cycle from the sweep start to the swap is checked.
  logic sweeping_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b0;
    end else if (sweep_start) begin
      sweeping_q <= 1'b1;
    end else if (swap || !u_rcfg.busy_q) begin
      sweeping_q <= 1'b0;
    end
  end

  a_sweep_no_request :
  assert property (@(posedge clk) disable iff (!checks_on)
      sweep_start || sweeping_q
      |-> ((queued | offered | admitted[0] | admitted[1] | tracked[0] | tracked[1]) & moving) == '0);

  // MOVE SWAP
  a_swap_no_snoop :
  assert property (@(posedge clk) disable iff (!checks_on)
      swap |-> ((snooped[0] | snooped[1]) & moving) == '0);
  a_swap_no_snoop_offer :
  assert property (@(posedge clk) disable iff (!checks_on) swap |-> (snoop_offered & moving) == '0);

  // DRAIN PROGRESS
  // Drain priority masks every other bidder of a bank from the cycle after the close, so each take
  // of the bank's offer while a closed core has a queued request takes one of those requests. The
  // bound therefore counts takes, not cycles. Tracker entries wait for the cores and memory, which
  // may take any time, and only the quiesce proof bounds them, under its delay assumptions.
  localparam int unsigned QUEUE_DEPTH = 4;  // requests per core and bank
  localparam int unsigned DRAIN_TAKES = NUM_CORES * QUEUE_DEPTH + 1;
  localparam int unsigned TAKES_W = $clog2(DRAIN_TAKES + 2);

  core_vec_t closed;

  assign closed = u_rcfg.rcfg_ing_req_close;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_drain
    logic               take;
    logic [TAKES_W-1:0] takes_q;
    logic               closed_queued;

    assign take = u_ingress.ing_pipe_req_valid[b] && u_ingress.pipe_ing_req_ready[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        takes_q <= '0;
      end else if (closed == '0) begin
        takes_q <= '0;
      end else if (take && (takes_q <= TAKES_W'(DRAIN_TAKES))) begin
        takes_q <= takes_q + 1'b1;
      end
    end

    always_comb begin
      closed_queued = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (closed[c] && u_ingress.req_head_valid[c][b]) begin
          closed_queued = 1'b1;
        end
      end
    end

    a_closed_drained :
    assert property (@(posedge clk) disable iff (!checks_on)
        takes_q > TAKES_W'(DRAIN_TAKES) |-> !closed_queued);
  end

  // WINDOW COPY
  a_copy_no_entry :
  assert property (@(posedge clk) disable iff (!checks_on) copy |-> range_entry == '0);
  a_copy_no_burst :
  assert property (@(posedge clk) disable iff (!checks_on) copy |-> !named_burst);

  /* verilator lint_on SYNCASYNCNET */

endmodule
