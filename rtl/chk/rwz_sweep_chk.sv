// Assertions on the sweep walker.
module rwz_sweep_chk
  import rwz_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          swp_pipe_init_valid,
    input row_idx_t                                      swp_pipe_init_row,
    input logic                                          swp_init_done,
    input logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_valid,
    input row_idx_t       [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_row,
    input logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] pipe_swp_pass_ready,
    input swp_scope_t                                    swp_pipe_scope,
    input logic           [NUM_BANKS-1:0]                pipe_swp_done_valid_s4,
    input swp_pass_done_t [NUM_BANKS-1:0]                pipe_swp_done_s4,
    input logic           [NUM_BANKS-1:0]                trk_swp_bi_free,
    input logic                                          rcfg_swp_start,
    input logic                                          swp_rcfg_done,
    input logic                                          swp_trk_sweep_active
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  logic [ROW_W:0] rows_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_written_q <= '0;
    end else if (swp_pipe_init_valid) begin
      rows_written_q <= rows_written_q + 1'b1;
    end
  end

  // INIT WALK
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      swp_pipe_init_valid |-> {1'b0, swp_pipe_init_row} == rows_written_q);

  a_no_row_after_done :
  assert property (@(posedge clk) disable iff (!checks_on) swp_init_done |-> !swp_pipe_init_valid);

  a_done_after_every_row :
  assert property (@(posedge clk) disable iff (!checks_on)
      swp_init_done |-> rows_written_q == (ROW_W + 1)'(ROWS_PER_SUBARRAY));

  a_done_sticky :
  assert property (@(posedge clk) disable iff (!checks_on) swp_init_done |=> swp_init_done);

  a_walk_unbroken :
  assert property (@(posedge clk) disable iff (!checks_on)
      swp_pipe_init_valid && (swp_pipe_init_row != row_idx_t'(ROWS_PER_SUBARRAY - 1)) |=>
      swp_pipe_init_valid);

  // SWEEP STATE
  // The sets in flight and the sets that finished a pass with no revisit, kept per bank.
  logic sweeping_q;
  logic [NUM_BANKS-1:0][SETS_PER_BANK-1:0] flight_q;
  logic [NUM_BANKS-1:0][SETS_PER_BANK-1:0] passed_q;
  logic [NUM_BANKS-1:0][SUBARRAYS-1:0] taken;
  logic [NUM_BANKS-1:0] pass_twice;
  logic [NUM_BANKS-1:0] done_unknown;

  always_comb begin
    pass_twice   = '0;
    done_unknown = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        taken[bank][sub] = swp_pipe_pass_valid[bank][sub] && pipe_swp_pass_ready[bank][sub];
        if (taken[bank][sub] && flight_q[bank][{swp_pipe_pass_row[bank][sub], sub[0]}]) begin
          pass_twice[bank] = 1'b1;
        end
      end
      if (pipe_swp_done_valid_s4[bank] && !flight_q[bank][pipe_swp_done_s4[bank].set]) begin
        done_unknown[bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b0;
      flight_q   <= '0;
      passed_q   <= '0;
    end else begin
      if (rcfg_swp_start && swp_init_done && !sweeping_q) begin
        sweeping_q <= 1'b1;
        passed_q   <= '0;
      end else if (swp_rcfg_done) begin
        sweeping_q <= 1'b0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (pipe_swp_done_valid_s4[bank]) begin
          flight_q[bank][pipe_swp_done_s4[bank].set] <= 1'b0;
          if (!pipe_swp_done_s4[bank].revisit) begin
            passed_q[bank][pipe_swp_done_s4[bank].set] <= 1'b1;
          end
        end
        for (int sub = 0; sub < SUBARRAYS; sub++) begin
          if (taken[bank][sub]) begin
            flight_q[bank][{swp_pipe_pass_row[bank][sub], sub[0]}] <= 1'b1;
          end
        end
      end
    end
  end

  // PASSES
  a_one_pass_per_set :
  assert property (@(posedge clk) disable iff (!checks_on) pass_twice == '0);

  a_done_of_pass_in_flight :
  assert property (@(posedge clk) disable iff (!checks_on) done_unknown == '0);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_one_pass_per_cycle :
    assert property (@(posedge clk) disable iff (!checks_on) $onehot0(taken[bank]));

    a_pass_every_other_cycle :
    assert property (@(posedge clk) disable iff (!checks_on) |taken[bank] |=> !(|swp_pipe_pass_valid[bank]));
  end

  // PHASE COUNTERS
  // Cycles of the last sweep until every set of both banks had its first pass and in all, with
  // the passes taken and those that came back for a revisit, read by the MOVE target test.
  logic [NUM_BANKS-1:0][SETS_PER_BANK-1:0] seen_q;
  logic [31:0] phase_sweep_cycles_q;
  logic [31:0] phase_walk_cycles_q;
  logic [31:0] phase_passes_q;
  logic [31:0] phase_revisits_q;
  logic [1:0] taken_count;
  logic [1:0] revisit_count;

  always_comb begin
    taken_count = '0;
    revisit_count = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      taken_count += 2'(|taken[bank]);
      revisit_count += 2'(pipe_swp_done_valid_s4[bank] && pipe_swp_done_s4[bank].revisit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      phase_sweep_cycles_q <= '0;
      phase_walk_cycles_q <= '0;
      phase_passes_q <= '0;
      phase_revisits_q <= '0;
    end else if (rcfg_swp_start && swp_init_done && !sweeping_q) begin
      seen_q <= '0;
      phase_sweep_cycles_q <= '0;
      phase_walk_cycles_q <= '0;
      phase_passes_q <= '0;
      phase_revisits_q <= '0;
    end else if (sweeping_q) begin
      phase_sweep_cycles_q <= phase_sweep_cycles_q + 1'b1;
      if (!(&seen_q)) begin
        phase_walk_cycles_q <= phase_walk_cycles_q + 1'b1;
      end
      phase_passes_q <= phase_passes_q + 32'(taken_count);
      phase_revisits_q <= phase_revisits_q + 32'(revisit_count);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int sub = 0; sub < SUBARRAYS; sub++) begin
          if (taken[bank][sub]) begin
            seen_q[bank][{swp_pipe_pass_row[bank][sub], sub[0]}] <= 1'b1;
          end
        end
      end
    end
  end

  // A set taken again in the same sweep is a revisit. In a filter sweep it waits for room for a
  // sweep BI in its bank.
  logic [NUM_BANKS-1:0] revisit_closed;

  always_comb begin
    revisit_closed = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        if (taken[bank][sub] && seen_q[bank][{swp_pipe_pass_row[bank][sub], sub[0]}]
            && !trk_swp_bi_free[bank]) begin
          revisit_closed[bank] = 1'b1;
        end
      end
    end
  end

  a_filter_revisit_with_room :
  assert property (@(posedge clk) disable iff (!checks_on)
      sweeping_q && !swp_pipe_scope.llc |-> revisit_closed == '0);

  a_pass_only_while_sweeping :
  assert property (@(posedge clk) disable iff (!checks_on) |swp_pipe_pass_valid |-> sweeping_q);

  a_llc_scope_by_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      sweeping_q && swp_pipe_scope.llc |-> swp_pipe_scope.by_range);

  a_scope_stable :
  assert property (@(posedge clk) disable iff (!checks_on) sweeping_q && $past(
      sweeping_q
  ) |-> $stable(
      swp_pipe_scope
  ));

  // END OF A SWEEP
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
      rcfg_swp_start |-> swp_init_done && !sweeping_q);

  a_done_only_while_sweeping :
  assert property (@(posedge clk) disable iff (!checks_on) swp_rcfg_done |-> sweeping_q);

  a_done_with_nothing_in_flight :
  assert property (@(posedge clk) disable iff (!checks_on) swp_rcfg_done |-> flight_q == '0);

  a_done_after_every_set :
  assert property (@(posedge clk) disable iff (!checks_on) swp_rcfg_done |-> &passed_q);

  // ACTIVE FLAG OF THE TRACKERS
  // The flag covers every pass from stage A to S4, and falls as the done is reported.
  a_active_over_the_sweep :
  assert property (@(posedge clk) disable iff (!checks_on)
      swp_trk_sweep_active == (sweeping_q && !swp_rcfg_done));

  a_active_over_passes :
  assert property (@(posedge clk) disable iff (!checks_on)
      (|swp_pipe_pass_valid || (flight_q != '0)) |-> swp_trk_sweep_active);

  /* verilator lint_on SYNCASYNCNET */

endmodule
