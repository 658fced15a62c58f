// Assertions on the sweep walker's share of each sub-array.
module rwz_sweep_lag_chk
  import rwz_pkg::*;
#(
    parameter int unsigned LAG_LIMIT = 3
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                sweep_start,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] offer_valid,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] offer_taken,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] cursor_done,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] cursor_idle,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_valid,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_force,
    input logic [NUM_BANKS-1:0][SUBARRAYS-1:0] pipe_swp_pass_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input swp_scope_t                          scope_q  // only its target is read
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CYCLES_PER_PASS = 4;
  localparam int unsigned LAG_W = 8;
  localparam logic [LAG_W-1:0] URGENT_LAG = LAG_W'(CYCLES_PER_PASS * LAG_LIMIT);
  localparam logic [LAG_W-1:0] LAG_BOUND = LAG_W'(CYCLES_PER_PASS * (LAG_LIMIT + 1));

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // LAG MODEL
  // Cycles owed to each cursor: one for each cycle it offers, two while its partner has nothing
  // left, and four paid back by each pass taken. A cursor ahead of its share, or with nothing to
  // offer, is owed nothing.
  logic [NUM_BANKS-1:0][SUBARRAYS-1:0][LAG_W-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (sweep_start) begin
      owed_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int sub = 0; sub < SUBARRAYS; sub++) begin
          automatic int owed = int'(owed_q[bank][sub]);
          if (offer_taken[bank][sub]) begin
            owed = (owed > CYCLES_PER_PASS) ? owed - CYCLES_PER_PASS : 0;
          end
          if (offer_valid[bank][sub]) begin
            owed += cursor_done[bank][SUBARRAYS-1-sub] ? 2 : 1;
          end else begin
            owed = 0;
          end
          owed_q[bank][sub] <= LAG_W'((owed > 255) ? 255 : owed);
        end
      end
    end
  end

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [SUBARRAYS-1:0] taken;
    logic [SUBARRAYS-1:0] forced;

    assign taken  = swp_pipe_pass_valid[bank] & pipe_swp_pass_ready[bank];
    assign forced = swp_pipe_pass_valid[bank] & swp_pipe_pass_force[bank];

    a_force_only_offered :
    assert property (@(posedge clk) disable iff (!checks_on)
        (swp_pipe_pass_force[bank] & ~swp_pipe_pass_valid[bank]) == '0);

    // A forced pass is taken at once, or the other forced pass is. An LLC MAINT pass also waits for
    // room in its sub-array's data pool, so the share is checked on filter sweeps only.
    a_forced_pass_taken :
    assert property (@(posedge clk) disable iff (!checks_on)
        (forced != '0) && !scope_q.llc |-> (taken & forced) != '0);

    for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
      a_lag_within_limit :
      assert property (@(posedge clk) disable iff (!checks_on)
          !cursor_idle[bank][sub] && !scope_q.llc |-> owed_q[bank][sub] < LAG_BOUND);

      // a pass is urgent only for a cursor owed its limit, so traffic gives up no slot otherwise
      a_urgent_only_when_owed :
      assert property (@(posedge clk) disable iff (!checks_on)
          swp_pipe_pass_force[bank][sub] |-> owed_q[bank][sub] >= URGENT_LAG);
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
