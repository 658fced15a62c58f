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

endmodule
