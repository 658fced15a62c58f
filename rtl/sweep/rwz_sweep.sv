// Sweep walker: writes every filter entry invalid after reset, both sub-arrays and both banks at once.
module rwz_sweep
  import rwz_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    output logic     swp_pipe_init_valid,
    output row_idx_t swp_pipe_init_row,
    output logic     swp_init_done
);

  logic     walk_q;
  logic     done_q;
  row_idx_t row_q;
  logic     last_row;

  assign last_row = (row_q == row_idx_t'(ROWS_PER_SUBARRAY - 1));

  // INIT WALK
  // The walk starts on the first edge after reset, so the init valid is low while reset is held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      done_q <= 1'b0;
      row_q  <= '0;
    end else begin
      if (!walk_q && !done_q) begin
        walk_q <= 1'b1;
      end else if (walk_q && last_row) begin
        walk_q <= 1'b0;
        done_q <= 1'b1;
      end
      if (walk_q && !last_row) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  assign swp_pipe_init_valid = walk_q;
  assign swp_pipe_init_row = row_q;
  assign swp_init_done = done_q;


endmodule
