// Snoop-filter pipeline of one bank: stage A select, tag and pLRU arrays, lookup and eager update.
module rwz_sf_pipe
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // STAGE A SOURCES
    input  logic        ing_pipe_req_valid,
    input  ing_req_t    ing_pipe_req,
    output logic        pipe_ing_req_ready,
    input  logic        ing_pipe_rel_valid,
    input  ing_rel_t    ing_pipe_rel,
    output logic        pipe_ing_rel_ready,
    input  logic        trk_pipe_replay_valid,
    input  trk_replay_t trk_pipe_replay,
    output logic        pipe_trk_replay_ready,

    // ADMISSION
    input  logic       trk_pipe_credit,
    input  trk_idx_t   trk_pipe_alloc_entry,
    output logic       pipe_trk_alloc_valid,
    output trk_alloc_t pipe_trk_alloc,

    // DOMAIN POLICY
    input core_vec_t [NUM_CORES-1:0] dec_pipe_core_dmask,
    input logic                      dec_pipe_strict,

    // HAZARD CAM
    output logic        pipe_trk_search_valid_s1,
    output trk_search_t pipe_trk_search_s1,
    input  logic        trk_pipe_hazard_s3,
    input  logic        trk_pipe_bi_avail_s3,

    // OUTCOME
    output logic         pipe_trk_update_valid_s4,
    output trk_update_t  pipe_trk_update_s4,
    output logic         pipe_mem_rd_valid_s3,
    output mem_rd_req_t  pipe_mem_rd_s3,
    output logic         pipe_rtr_relcomp_valid_s4,
    output rtr_relcomp_t pipe_rtr_relcomp_s4,

    // INIT WALK
    input logic     swp_pipe_init_valid,
    input row_idx_t swp_pipe_init_row,

    // ERRORS
    output logic       pipe_ecc_err_valid,
    output err_event_t pipe_ecc_err,
    output logic       pipe_policy_err_valid,
    output err_event_t pipe_policy_err
);

endmodule
