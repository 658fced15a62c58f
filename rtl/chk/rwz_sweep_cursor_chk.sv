// Assertions on one sweep cursor.
module rwz_sweep_cursor_chk #(
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned LAG_LIMIT   = 3,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned LAG_W       = $clog2(4 * (LAG_LIMIT + 2))
) (
    input logic               clk,
    input logic               rst_n,
    input logic               offer_valid,
    input logic               offer_taken,
    input logic               pass_done_valid,
    input logic               pass_done_revisit,
    input logic               revisit_open,
    input logic               retry_valid,
    input logic               retry_pop,
    input logic [COUNT_W-1:0] flight_q,
    input logic [COUNT_W-1:0] queued,
    input logic [    LAG_W:0] paid_sum
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  a_take_offered :
  assert property (@(posedge clk) disable iff (!checks_on) offer_taken |-> offer_valid);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!checks_on) pass_done_valid |-> flight_q != '0);

  a_revisit_has_room :
  assert property (@(posedge clk) disable iff (!checks_on)
      pass_done_valid && pass_done_revisit |-> queued != COUNT_W'(QUEUE_DEPTH));

  a_slots_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      (COUNT_W + 1)'(flight_q) + (COUNT_W + 1)'(queued) <= (COUNT_W + 1)'(QUEUE_DEPTH));

  a_revisit_only_when_open :
  assert property (@(posedge clk) disable iff (!checks_on) retry_pop |-> revisit_open);

  a_open_revisit_offered :
  assert property (@(posedge clk) disable iff (!checks_on) retry_valid && revisit_open |-> offer_valid);

  // The paid lag is at least one pass below the largest count and a step adds at most two, so the
  // saturation arm is never taken. Coverage excludes that arm, and this keeps the reason checked.
  a_paid_lag_never_saturates :
  assert property (@(posedge clk) disable iff (!checks_on) !paid_sum[LAG_W]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
