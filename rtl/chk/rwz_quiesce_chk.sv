// Checks of the reconfiguration engine's settled statuses.
module rwz_quiesce_chk
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
#(
    // Cycles from a core's close to the end of its last request. The proof bounds this with its
    // own delays, while the testbench memory takes 80 cycles, hence the larger value here.
    parameter int unsigned DRAIN_BOUND = 1000
) (
    input logic clk,
    input logic rst_n
);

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
  logic [NUM_BANKS-1:0] range_entry;
  logic                 range_burst;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_range
    logic [TRK_ENTRIES-1:0] live;

    assign live = {
      g_bank[b].u_bank.u_trk.bi_active,
      ~(g_bank[b].u_bank.u_trk.free_entries | g_bank[b].u_bank.u_trk.kept_entries)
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
    range_burst = 1'b0;
    for (int i = 0; i < BYP_BURSTS; i++) begin
      if (u_byp.u_wr.ring_valid_q[i] && u_byp.u_wr.ring_q[i].ok &&
          in_held(held, u_byp.u_wr.ring_q[i].addr[PA_W-1:PAGE_LSB])) begin
        range_burst = 1'b1;
      end
      if (u_byp.u_rd.ring_valid_q[i] && u_byp.u_rd.ring_q[i].ok &&
          in_held(held, u_byp.u_rd.ring_q[i].addr[PA_W-1:PAGE_LSB])) begin
        range_burst = 1'b1;
      end
    end
  end

  // MOVE SWEEP START
  a_sweep_start_no_queued :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> (queued & moving) == '0);
  a_sweep_start_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> (offered & moving) == '0);
  a_sweep_start_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_start |-> ((tracked[0] | tracked[1]) & moving) == '0);

  // MOVE SWAP
  a_swap_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> ((snooped[0] | snooped[1]) & moving) == '0);
  a_swap_no_snoop_offer :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> (snoop_offered & moving) == '0);

  // DRAIN PROGRESS
  localparam int unsigned DRAIN_W = $clog2(DRAIN_BOUND + 2);

  logic [DRAIN_W-1:0] closed_cycles_q;
  core_vec_t          closed;

  assign closed = u_rcfg.rcfg_ing_req_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_cycles_q <= '0;
    end else if (closed == '0) begin
      closed_cycles_q <= '0;
    end else if (closed_cycles_q <= DRAIN_W'(DRAIN_BOUND)) begin
      closed_cycles_q <= closed_cycles_q + 1'b1;
    end
  end

  a_closed_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      closed_cycles_q > DRAIN_W'(DRAIN_BOUND)
      |-> ((queued | offered | tracked[0] | tracked[1]) & closed) == '0);

  // WINDOW COPY
  a_copy_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) copy |-> range_entry == '0);
  a_copy_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) copy |-> !range_burst);

  /* verilator lint_on SYNCASYNCNET */

endmodule
