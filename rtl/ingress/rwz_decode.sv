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

endmodule
