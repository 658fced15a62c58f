// Assertions on the per-core domain lookup of the decode unit.
module rwz_decode_chk
  import rwz_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input core_vec_t   [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    input domain_idx_t [  NUM_CORES-1:0] dec_core_domain,
    input core_vec_t   [  NUM_CORES-1:0] dec_pipe_core_dmask
);

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    domain_idx_t lowest;

    always_comb begin
      lowest = '0;
      for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
        if (dec_reg_active_dmask[d][c]) begin
          lowest = domain_idx_t'(d);
        end
      end
    end

    a_lowest_domain :
    assert property (@(posedge clk) disable iff (!rst_n) dec_core_domain[c] == lowest);

    a_domain_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_pipe_core_dmask[c] == dec_reg_active_dmask[dec_core_domain[c]]);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
