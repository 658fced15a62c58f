// Transaction tracker of one bank: entries, hazard CAM, replay, back-invalidation entries and completion.
module rwz_trk
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // ADMISSION AND REPLAY
    output logic        trk_pipe_credit,
    output trk_idx_t    trk_pipe_alloc_entry,
    input  logic        pipe_trk_alloc_valid,
    input  trk_alloc_t  pipe_trk_alloc,
    output logic        trk_pipe_replay_valid,
    output trk_replay_t trk_pipe_replay,
    input  logic        pipe_trk_replay_ready,

    // PIPELINE
    input  logic        pipe_trk_search_valid_s1,
    input  trk_search_t pipe_trk_search_s1,
    output logic        trk_pipe_hazard_s3,
    output logic        trk_pipe_bi_avail_s3,
    input  logic        pipe_trk_update_valid_s4,
    input  trk_update_t pipe_trk_update_s4,

    // SNOOP ENGINE
    output logic       trk_snp_alloc_valid,
    output trk_idx_t   trk_snp_alloc_entry,
    output logic       trk_snp_start_valid,
    output snp_start_t trk_snp_start,
    output logic       trk_snp_relseen_valid,
    output trk_vec_t   trk_snp_relseen_entries,
    output core_idx_t  trk_snp_relseen_core,
    input  logic       snp_trk_done_valid,
    input  snp_done_t  snp_trk_done,

    // MEMORY MASTER
    output logic         trk_mem_rd_valid,
    output mem_rd_req_t  trk_mem_rd,
    input  logic         mem_trk_rd_ready,
    input  logic         mem_trk_rd_done_valid,
    input  mem_rd_done_t mem_trk_rd_done,

    // RESPONSE ROUTER
    output logic         trk_rtr_rsp_valid,
    output rtr_rsp_req_t trk_rtr_rsp,
    input  logic         rtr_trk_rsp_ready,
    input  core_vec_t    rtr_trk_core_ready,
    input  logic         rtr_trk_done_valid,
    input  trk_idx_t     rtr_trk_done_entry,

    // STATUS AND ERRORS
    output logic       trk_idle,
    output logic       trk_err_valid,
    output err_event_t trk_err
);

endmodule
