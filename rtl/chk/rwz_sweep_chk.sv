// Assertions on the init walk of the sweep walker.
module rwz_sweep_chk
  import rwz_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     swp_pipe_init_valid,
    input row_idx_t swp_pipe_init_row,
    input logic     swp_init_done
);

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

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      swp_pipe_init_valid |-> {1'b0, swp_pipe_init_row} == rows_written_q);

  a_no_row_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) swp_init_done |-> !swp_pipe_init_valid);

  a_done_after_every_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      swp_init_done |-> rows_written_q == (ROW_W + 1)'(ROWS_PER_SUBARRAY));

  a_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) swp_init_done |=> swp_init_done);

  a_walk_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      swp_pipe_init_valid && (swp_pipe_init_row != row_idx_t'(ROWS_PER_SUBARRAY - 1)) |=>
      swp_pipe_init_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule
