// Core port ingress: per-core per-bank request queues, bank arbiters and the release and snoop-response paths.
module rwz_ingress
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic swp_ing_init_done,

    // CORE PORTS
    input  logic       [NUM_CORES-1:0] core_node_req_valid,
    output logic       [NUM_CORES-1:0] node_core_req_ready,
    input  core_req_t  [NUM_CORES-1:0] core_node_req,
    input  logic       [NUM_CORES-1:0] core_node_rel_valid,
    output logic       [NUM_CORES-1:0] node_core_rel_ready,
    input  core_rel_t  [NUM_CORES-1:0] core_node_rel,
    input  logic       [NUM_CORES-1:0] core_node_srsp_valid,
    output logic       [NUM_CORES-1:0] node_core_srsp_ready,
    input  core_srsp_t [NUM_CORES-1:0] core_node_srsp,

    // REQUESTS TO STAGE A, one arbiter per bank
    output logic     [NUM_BANKS-1:0] ing_pipe_req_valid,
    output ing_req_t [NUM_BANKS-1:0] ing_pipe_req,
    input  logic     [NUM_BANKS-1:0] pipe_ing_req_ready,

    // RELEASES TO STAGE A, offered only once their data sits in the writeback buffer
    output logic     [NUM_BANKS-1:0] ing_pipe_rel_valid,
    output ing_rel_t [NUM_BANKS-1:0] ing_pipe_rel,
    input  logic     [NUM_BANKS-1:0] pipe_ing_rel_ready,

    // WRITEBACK DATA TO THE MEMORY MASTERS
    output logic     [NUM_BANKS-1:0] ing_mem_wb_valid,
    output wb_beat_t [NUM_BANKS-1:0] ing_mem_wb,
    input  logic     [NUM_BANKS-1:0] mem_ing_wb_ready,

    // SNOOP RESPONSES TO THE SNOOP ENGINES, routed by tag
    output logic      [NUM_BANKS-1:0] ing_snp_srsp_valid,
    output ing_srsp_t [NUM_BANKS-1:0] ing_snp_srsp,
    input  logic      [NUM_BANKS-1:0] snp_ing_srsp_ready,

    // ERRORS
    output logic       ing_err_valid,
    output err_event_t ing_err
);

endmodule
