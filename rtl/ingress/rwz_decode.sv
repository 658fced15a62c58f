// Domain policy: active and shadow domain masks and the per-core domain lookup.
module rwz_decode
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SHADOW SET FROM THE REGISTERS
    input core_vec_t [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input logic                        reg_dec_strict,
    input logic                        rcfg_dec_swap,         // shadow becomes active this cycle

    // ACTIVE SET
    output core_vec_t   [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    output domain_idx_t [  NUM_CORES-1:0] dec_core_domain,
    output core_vec_t   [  NUM_CORES-1:0] dec_pipe_core_dmask,   // cores sharing each core's domain
    output logic                          dec_pipe_strict
);

  core_vec_t   [NUM_DOMAINS-1:0] active_q;
  domain_idx_t [  NUM_CORES-1:0] core_domain_q;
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

  // ACTIVE SET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        active_q[d] <= (d == 0) ? '1 : '0;
      end
      core_domain_q <= '0;
      core_dmask_q  <= '1;
    end else if (rcfg_dec_swap) begin
      active_q      <= reg_dec_shadow_dmask;
      core_domain_q <= shadow_core_domain;
      core_dmask_q  <= shadow_core_dmask;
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
  assign dec_core_domain = core_domain_q;
  assign dec_pipe_core_dmask = core_dmask_q;
  assign dec_pipe_strict = strict_q;


endmodule
