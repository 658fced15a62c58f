// Response router: responses and snoops of both banks to the sixteen core ports.
module rwz_rsp_router
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RESPONSES FROM THE TRACKERS
    input  logic         [NUM_BANKS-1:0] trk_rtr_rsp_valid,
    input  rtr_rsp_req_t [NUM_BANKS-1:0] trk_rtr_rsp,
    output logic         [NUM_BANKS-1:0] rtr_trk_rsp_ready,
    output core_vec_t    [NUM_BANKS-1:0] rtr_trk_core_ready,
    output logic         [NUM_BANKS-1:0] rtr_trk_done_valid,
    output trk_idx_t     [NUM_BANKS-1:0] rtr_trk_done_entry,

    // LINE-DATA BUFFER READS
    output logic    [NUM_BANKS-1:0] rtr_mem_ldb_rd_valid,
    output ldb_rd_t [NUM_BANKS-1:0] rtr_mem_ldb_rd,
    input  beat_t   [NUM_BANKS-1:0] mem_rtr_ldb_rdata,

    // RELCOMP FROM THE PIPELINES, always taken
    input logic         [NUM_BANKS-1:0] pipe_rtr_relcomp_valid,
    input rtr_relcomp_t [NUM_BANKS-1:0] pipe_rtr_relcomp,

    // SNP OFFERS FROM THE SNOOP ENGINES
    input  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] snp_rtr_snp_valid,
    input  core_snp_t [NUM_BANKS-1:0][NUM_CORES-1:0] snp_rtr_snp,
    output logic      [NUM_BANKS-1:0][NUM_CORES-1:0] rtr_snp_snp_ready,

    // CORE PORTS
    output logic      [NUM_CORES-1:0] node_core_rsp_valid,
    input  logic      [NUM_CORES-1:0] core_node_rsp_ready,
    output core_rsp_t [NUM_CORES-1:0] node_core_rsp,
    output logic      [NUM_CORES-1:0] node_core_snp_valid,
    input  logic      [NUM_CORES-1:0] core_node_snp_ready,
    output core_snp_t [NUM_CORES-1:0] node_core_snp,

    output logic rtr_idle
);

endmodule
