// Assertions on the active sets of the decode unit.
module rwz_decode_chk
  import rwz_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input core_vec_t   [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input win_t        [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    input logic                          rcfg_dec_swap_dmask,
    input logic                          rcfg_dec_win_copy_valid,
    input window_idx_t                   rcfg_dec_win_copy_idx,
    input core_vec_t   [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    input win_t        [NUM_WINDOWS-1:0] dec_active_win,
    input core_vec_t   [  NUM_CORES-1:0] dec_pipe_core_dmask
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  // previous cycle out of reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // DOMAIN LOOKUP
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

    a_domain_mask :
    assert property (@(posedge clk) disable iff (!checks_on)
        dec_pipe_core_dmask[c] == dec_reg_active_dmask[lowest]);
  end

  // MASK SWAP
  a_swap_loads_all_masks :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      rcfg_dec_swap_dmask
  ) |-> dec_reg_active_dmask == $past(
      reg_dec_shadow_dmask
  ));

  a_masks_hold_without_swap :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && !$past(
      rcfg_dec_swap_dmask
  ) |-> $stable(
      dec_reg_active_dmask
  ));

  a_one_change_at_a_time :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(rcfg_dec_swap_dmask && rcfg_dec_win_copy_valid));

  // WINDOW COPY, the named window alone
  // The copy condition is written out in each $past, because Verilator 5.052 samples a net declared
  // inside a generate block one cycle late under $past.
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window
    a_named_window_copied :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
        rcfg_dec_win_copy_valid && (rcfg_dec_win_copy_idx == window_idx_t'(w))
    ) |-> dec_active_win[w] == $past(
        reg_dec_shadow_win[w]
    ));

    a_other_windows_hold :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && !$past(
        rcfg_dec_win_copy_valid && (rcfg_dec_win_copy_idx == window_idx_t'(w))
    ) |-> $stable(
        dec_active_win[w]
    ));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
