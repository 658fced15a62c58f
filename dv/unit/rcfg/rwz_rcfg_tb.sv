// Unit bench top: the reconfiguration engine driving the sweep walker, with both units' other ports open.
module rwz_rcfg_tb
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMANDS AND REGISTER SETS
    input  core_vec_t   [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input  win_t        [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    input  core_vec_t   [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    input  win_t        [NUM_WINDOWS-1:0] dec_active_win,
    input  logic                          reg_rcfg_cmd_valid,
    input  rcfg_cmd_t                     reg_rcfg_cmd,
    output logic                          rcfg_reg_busy,
    output rcfg_op_e                      rcfg_reg_op,
    output logic        [    EPOCH_W-1:0] rcfg_reg_epoch,
    output logic                          rcfg_reg_done,
    output logic                          rcfg_dec_swap_dmask,
    output logic                          rcfg_dec_win_copy_valid,
    output window_idx_t                   rcfg_dec_win_copy_idx,

    // INGRESS, TRACKERS, BYPASS AND MEMORY MASTERS
    output core_vec_t                     rcfg_ing_req_close,
    output core_vec_t                     rcfg_ing_drain_prio,
    output page_range_t [            1:0] rcfg_ing_hold,
    input  core_vec_t                     ing_rcfg_queued_cores,
    output page_range_t [            1:0] rcfg_trk_range,
    input  logic        [  NUM_BANKS-1:0] trk_rcfg_range_busy,
    input  core_vec_t   [  NUM_BANKS-1:0] trk_rcfg_req_cores,
    input  core_vec_t   [  NUM_BANKS-1:0] trk_rcfg_snp_cores,
    output page_range_t [            1:0] rcfg_byp_hold,
    input  logic        [NUM_WINDOWS-1:0] byp_rcfg_win_busy,
    output logic                          rcfg_mem_wb_snap,
    input  logic        [  NUM_BANKS-1:0] mem_rcfg_wb_snap_busy,
    output logic                          rcfg_err_valid,
    output err_event_t                    rcfg_err,

    // SWEEP WALKER TOWARD THE BANKS
    output logic                                          swp_pipe_init_valid,
    output row_idx_t                                      swp_pipe_init_row,
    output logic                                          swp_init_done,
    output logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_valid,
    output row_idx_t       [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_row,
    output logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_force,
    input  logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] pipe_swp_pass_ready,
    output swp_scope_t                                    swp_pipe_scope,
    input  logic           [NUM_BANKS-1:0]                pipe_swp_done_valid_s4,
    input  swp_pass_done_t [NUM_BANKS-1:0]                pipe_swp_done_s4,
    input  logic           [NUM_BANKS-1:0]                trk_swp_bi_free_next,  // room in the next cycle

    // BETWEEN THE TWO UNITS, watched by the bench
    output logic       rcfg_swp_start,
    output swp_scope_t rcfg_swp_scope,
    output logic       swp_rcfg_done,
    output logic       swp_trk_sweep_active
);

  // The trackers' room flags come from flops, so the bench gives each cycle's value a cycle ahead.
  logic [NUM_BANKS-1:0] trk_swp_bi_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_swp_bi_free <= '1;
    end else begin
      trk_swp_bi_free <= trk_swp_bi_free_next;
    end
  end

  rwz_sweep u_sweep (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .swp_pipe_init_valid   (swp_pipe_init_valid),
      .swp_pipe_init_row     (swp_pipe_init_row),
      .swp_init_done         (swp_init_done),
      .swp_pipe_pass_valid   (swp_pipe_pass_valid),
      .swp_pipe_pass_row     (swp_pipe_pass_row),
      .swp_pipe_pass_force   (swp_pipe_pass_force),
      .pipe_swp_pass_ready   (pipe_swp_pass_ready),
      .swp_pipe_scope        (swp_pipe_scope),
      .pipe_swp_done_valid_s4(pipe_swp_done_valid_s4),
      .pipe_swp_done_s4      (pipe_swp_done_s4),
      .trk_swp_bi_free       (trk_swp_bi_free),
      .rcfg_swp_start        (rcfg_swp_start),
      .rcfg_swp_scope        (rcfg_swp_scope),
      .swp_rcfg_done         (swp_rcfg_done),
      .swp_trk_sweep_active  (swp_trk_sweep_active)
  );

  rwz_rcfg u_rcfg (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reg_dec_shadow_dmask   (reg_dec_shadow_dmask),
      .reg_dec_shadow_win     (reg_dec_shadow_win),
      .dec_reg_active_dmask   (dec_reg_active_dmask),
      .dec_active_win         (dec_active_win),
      .reg_rcfg_cmd_valid     (reg_rcfg_cmd_valid),
      .reg_rcfg_cmd           (reg_rcfg_cmd),
      .swp_init_done          (swp_init_done),
      .rcfg_reg_busy          (rcfg_reg_busy),
      .rcfg_reg_op            (rcfg_reg_op),
      .rcfg_reg_epoch         (rcfg_reg_epoch),
      .rcfg_reg_done          (rcfg_reg_done),
      .rcfg_dec_swap_dmask    (rcfg_dec_swap_dmask),
      .rcfg_dec_win_copy_valid(rcfg_dec_win_copy_valid),
      .rcfg_dec_win_copy_idx  (rcfg_dec_win_copy_idx),
      .rcfg_swp_start         (rcfg_swp_start),
      .rcfg_swp_scope         (rcfg_swp_scope),
      .swp_rcfg_done          (swp_rcfg_done),
      .rcfg_ing_req_close     (rcfg_ing_req_close),
      .rcfg_ing_drain_prio    (rcfg_ing_drain_prio),
      .rcfg_ing_hold          (rcfg_ing_hold),
      .ing_rcfg_queued_cores  (ing_rcfg_queued_cores),
      .rcfg_trk_range         (rcfg_trk_range),
      .trk_rcfg_range_busy    (trk_rcfg_range_busy),
      .trk_rcfg_req_cores     (trk_rcfg_req_cores),
      .trk_rcfg_snp_cores     (trk_rcfg_snp_cores),
      .rcfg_byp_hold          (rcfg_byp_hold),
      .byp_rcfg_win_busy      (byp_rcfg_win_busy),
      .rcfg_mem_wb_snap       (rcfg_mem_wb_snap),
      .mem_rcfg_wb_snap_busy  (mem_rcfg_wb_snap_busy),
      .rcfg_err_valid         (rcfg_err_valid),
      .rcfg_err               (rcfg_err)
  );

endmodule
