// Domain and window policy with its active and shadow sets.
module rwz_decode
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SHADOW SET FROM THE REGISTERS
    input core_vec_t [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input win_t      [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    input logic                        reg_dec_strict,

    // SWAP AND COPY FROM THE RECONFIGURATION ENGINE
    input logic        rcfg_dec_swap_dmask,      // all shadow masks become active
    input logic        rcfg_dec_win_copy_valid,  // named window goes live
    input window_idx_t rcfg_dec_win_copy_idx,

    // ACTIVE SET
    output core_vec_t [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    output win_t      [NUM_WINDOWS-1:0] dec_active_win,
    output core_vec_t [  NUM_CORES-1:0] dec_pipe_core_dmask,   // cores sharing each core's domain
    output logic                        dec_pipe_strict
);

  core_vec_t   [NUM_DOMAINS-1:0] active_q;
  win_t        [NUM_WINDOWS-1:0] active_win_q;
  core_vec_t   [  NUM_CORES-1:0] core_dmask_q;
  logic                          strict_q;
  domain_idx_t [  NUM_CORES-1:0] shadow_core_domain;
  core_vec_t   [  NUM_CORES-1:0] shadow_core_dmask;

  // SHADOW LOOKUP
  // The per-core lookup is made on the shadow set and loaded with the swap, so stage A reads
  // each core's mask from a flop.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      shadow_core_domain[c] = '0;
      for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
        if (reg_dec_shadow_dmask[d][c]) begin
          shadow_core_domain[c] = domain_idx_t'(d);
        end
      end
      shadow_core_dmask[c] = reg_dec_shadow_dmask[shadow_core_domain[c]];
    end
  end

  // ACTIVE MASKS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        active_q[d] <= (d == 0) ? '1 : '0;
      end
      core_dmask_q <= '1;
    end else if (rcfg_dec_swap_dmask) begin
      active_q     <= reg_dec_shadow_dmask;
      core_dmask_q <= shadow_core_dmask;
    end
  end

  // ACTIVE WINDOWS
  // A copy loads the one window it names, so a window staged but never commanded stays inactive.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_win_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (rcfg_dec_win_copy_valid && (rcfg_dec_win_copy_idx == window_idx_t'(w))) begin
          active_win_q[w] <= reg_dec_shadow_win[w];
        end
      end
    end
  end

  // MODE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_q <= 1'b0;
    end else begin
      strict_q <= reg_dec_strict;
    end
  end

  assign dec_reg_active_dmask = active_q;
  assign dec_active_win = active_win_q;
  assign dec_pipe_core_dmask = core_dmask_q;
  assign dec_pipe_strict = strict_q;

endmodule
