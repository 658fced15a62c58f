// Snoop engine of one bank: per-target snoop sends, response collection and dirty-data forwarding.
module rwz_snp_eng
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // TRACKER
    input  logic       trk_snp_alloc_valid,
    input  trk_idx_t   trk_snp_alloc_entry,
    input  logic       trk_snp_start_valid,
    input  snp_start_t trk_snp_start,
    input  logic       trk_snp_relseen_valid,
    input  trk_vec_t   trk_snp_relseen_entries,
    input  core_idx_t  trk_snp_relseen_core,
    output logic       snp_trk_done_valid,
    output snp_done_t  snp_trk_done,

    // SNP OFFERS, one per core, merged with the other bank by the router
    output logic      [NUM_CORES-1:0] snp_rtr_snp_valid,
    output core_snp_t [NUM_CORES-1:0] snp_rtr_snp,
    input  logic      [NUM_CORES-1:0] rtr_snp_snp_ready,

    // SNOOP RESPONSES
    input  logic      ing_snp_srsp_valid,
    input  ing_srsp_t ing_snp_srsp,
    output logic      snp_ing_srsp_ready,

    // DATA
    output logic     snp_mem_ldb_valid,
    output ldb_wr_t  snp_mem_ldb,
    output logic     snp_mem_wb_valid,
    output wb_beat_t snp_mem_wb,
    input  logic     mem_snp_wb_ready,

    // ERRORS
    output logic       snp_err_valid,
    output err_event_t snp_err
);

endmodule
