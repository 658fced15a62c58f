// Reconfiguration engine and decode as rwz_top joins them, compared whole by the rcfg-03 miter.
module rwz_rcfg_decode_eq
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input  core_vec_t   [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input  win_t        [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    input  logic                          reg_dec_strict,
    input  logic                          reg_rcfg_cmd_valid,
    input  rcfg_cmd_t                     reg_rcfg_cmd,
    input  logic                          swp_init_done,
    output logic                          rcfg_reg_busy,
    output rcfg_op_e                      rcfg_reg_op,
    output logic        [    EPOCH_W-1:0] rcfg_reg_epoch,
    output logic                          rcfg_reg_done,
    output core_vec_t   [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    output win_t        [NUM_WINDOWS-1:0] dec_active_win,
    output core_vec_t   [  NUM_CORES-1:0] dec_pipe_core_dmask,
    output logic                          dec_pipe_strict,

    // SWEEP WALKER, INGRESS, TRACKERS AND BYPASS
    output logic                          rcfg_swp_start,
    output swp_scope_t                    rcfg_swp_scope,
    input  logic                          swp_rcfg_done,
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
    output err_event_t                    rcfg_err
);

  logic        rcfg_dec_swap_dmask;
  logic        rcfg_dec_win_copy_valid;
  window_idx_t rcfg_dec_win_copy_idx;

  rwz_decode u_decode (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reg_dec_shadow_dmask   (reg_dec_shadow_dmask),
      .reg_dec_shadow_win     (reg_dec_shadow_win),
      .reg_dec_strict         (reg_dec_strict),
      .rcfg_dec_swap_dmask    (rcfg_dec_swap_dmask),
      .rcfg_dec_win_copy_valid(rcfg_dec_win_copy_valid),
      .rcfg_dec_win_copy_idx  (rcfg_dec_win_copy_idx),
      .dec_reg_active_dmask   (dec_reg_active_dmask),
      .dec_active_win         (dec_active_win),
      .dec_pipe_core_dmask    (dec_pipe_core_dmask),
      .dec_pipe_strict        (dec_pipe_strict)
  );

  rwz_rcfg u_rcfg (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reg_rcfg_cmd_valid     (reg_rcfg_cmd_valid),
      .reg_rcfg_cmd           (reg_rcfg_cmd),
      .reg_dec_shadow_dmask   (reg_dec_shadow_dmask),
      .reg_dec_shadow_win     (reg_dec_shadow_win),
      .dec_reg_active_dmask   (dec_reg_active_dmask),
      .dec_active_win         (dec_active_win),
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
