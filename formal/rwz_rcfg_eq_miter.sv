// Miter of the reconfiguration engine and decode against a copy with mutant rcfg-03 applied.
module rwz_rcfg_eq_miter
  import rwz_pkg::*;
(
    input logic clk,
    input core_vec_t   [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input win_t        [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    input logic reg_dec_strict,
    input logic reg_rcfg_cmd_valid,
    input rcfg_cmd_t reg_rcfg_cmd,
    input logic swp_init_done,
    input logic swp_rcfg_done,
    input core_vec_t ing_rcfg_queued_cores,
    input logic        [  NUM_BANKS-1:0] trk_rcfg_range_busy,
    input core_vec_t   [  NUM_BANKS-1:0] trk_rcfg_req_cores,
    input core_vec_t   [  NUM_BANKS-1:0] trk_rcfg_snp_cores,
    input logic        [NUM_WINDOWS-1:0] byp_rcfg_win_busy,
    input logic        [  NUM_BANKS-1:0] mem_rcfg_wb_snap_busy
);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // BOTH SIDES
  logic gold_rcfg_reg_busy;
  rcfg_op_e gold_rcfg_reg_op;
  logic        [    EPOCH_W-1:0] gold_rcfg_reg_epoch;
  logic gold_rcfg_reg_done;
  core_vec_t   [NUM_DOMAINS-1:0] gold_dec_reg_active_dmask;
  win_t        [NUM_WINDOWS-1:0] gold_dec_active_win;
  core_vec_t   [  NUM_CORES-1:0] gold_dec_pipe_core_dmask;
  logic gold_dec_pipe_strict;
  logic gold_rcfg_swp_start;
  swp_scope_t gold_rcfg_swp_scope;
  core_vec_t gold_rcfg_ing_req_close;
  core_vec_t gold_rcfg_ing_drain_prio;
  page_range_t [            1:0] gold_rcfg_ing_hold;
  page_range_t [            1:0] gold_rcfg_trk_range;
  page_range_t [            1:0] gold_rcfg_byp_hold;
  logic gold_rcfg_mem_wb_snap;
  logic gold_rcfg_err_valid;
  err_event_t gold_rcfg_err;
  logic mutant_rcfg_reg_busy;
  rcfg_op_e mutant_rcfg_reg_op;
  logic        [    EPOCH_W-1:0] mutant_rcfg_reg_epoch;
  logic mutant_rcfg_reg_done;
  core_vec_t   [NUM_DOMAINS-1:0] mutant_dec_reg_active_dmask;
  win_t        [NUM_WINDOWS-1:0] mutant_dec_active_win;
  core_vec_t   [  NUM_CORES-1:0] mutant_dec_pipe_core_dmask;
  logic mutant_dec_pipe_strict;
  logic mutant_rcfg_swp_start;
  swp_scope_t mutant_rcfg_swp_scope;
  core_vec_t mutant_rcfg_ing_req_close;
  core_vec_t mutant_rcfg_ing_drain_prio;
  page_range_t [            1:0] mutant_rcfg_ing_hold;
  page_range_t [            1:0] mutant_rcfg_trk_range;
  page_range_t [            1:0] mutant_rcfg_byp_hold;
  logic mutant_rcfg_mem_wb_snap;
  logic mutant_rcfg_err_valid;
  err_event_t mutant_rcfg_err;

  rwz_rcfg_decode_eq u_gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_dec_shadow_dmask (reg_dec_shadow_dmask),
      .reg_dec_shadow_win   (reg_dec_shadow_win),
      .reg_dec_strict       (reg_dec_strict),
      .reg_rcfg_cmd_valid   (reg_rcfg_cmd_valid),
      .reg_rcfg_cmd         (reg_rcfg_cmd),
      .swp_init_done        (swp_init_done),
      .swp_rcfg_done        (swp_rcfg_done),
      .ing_rcfg_queued_cores(ing_rcfg_queued_cores),
      .trk_rcfg_range_busy  (trk_rcfg_range_busy),
      .trk_rcfg_req_cores   (trk_rcfg_req_cores),
      .trk_rcfg_snp_cores   (trk_rcfg_snp_cores),
      .byp_rcfg_win_busy    (byp_rcfg_win_busy),
      .mem_rcfg_wb_snap_busy(mem_rcfg_wb_snap_busy),
      .rcfg_reg_busy        (gold_rcfg_reg_busy),
      .rcfg_reg_op          (gold_rcfg_reg_op),
      .rcfg_reg_epoch       (gold_rcfg_reg_epoch),
      .rcfg_reg_done        (gold_rcfg_reg_done),
      .dec_reg_active_dmask (gold_dec_reg_active_dmask),
      .dec_active_win       (gold_dec_active_win),
      .dec_pipe_core_dmask  (gold_dec_pipe_core_dmask),
      .dec_pipe_strict      (gold_dec_pipe_strict),
      .rcfg_swp_start       (gold_rcfg_swp_start),
      .rcfg_swp_scope       (gold_rcfg_swp_scope),
      .rcfg_ing_req_close   (gold_rcfg_ing_req_close),
      .rcfg_ing_drain_prio  (gold_rcfg_ing_drain_prio),
      .rcfg_ing_hold        (gold_rcfg_ing_hold),
      .rcfg_trk_range       (gold_rcfg_trk_range),
      .rcfg_byp_hold        (gold_rcfg_byp_hold),
      .rcfg_mem_wb_snap     (gold_rcfg_mem_wb_snap),
      .rcfg_err_valid       (gold_rcfg_err_valid),
      .rcfg_err             (gold_rcfg_err)
  );

  rwz_rcfg_decode_eq_mutant u_mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_dec_shadow_dmask (reg_dec_shadow_dmask),
      .reg_dec_shadow_win   (reg_dec_shadow_win),
      .reg_dec_strict       (reg_dec_strict),
      .reg_rcfg_cmd_valid   (reg_rcfg_cmd_valid),
      .reg_rcfg_cmd         (reg_rcfg_cmd),
      .swp_init_done        (swp_init_done),
      .swp_rcfg_done        (swp_rcfg_done),
      .ing_rcfg_queued_cores(ing_rcfg_queued_cores),
      .trk_rcfg_range_busy  (trk_rcfg_range_busy),
      .trk_rcfg_req_cores   (trk_rcfg_req_cores),
      .trk_rcfg_snp_cores   (trk_rcfg_snp_cores),
      .byp_rcfg_win_busy    (byp_rcfg_win_busy),
      .mem_rcfg_wb_snap_busy(mem_rcfg_wb_snap_busy),
      .rcfg_reg_busy        (mutant_rcfg_reg_busy),
      .rcfg_reg_op          (mutant_rcfg_reg_op),
      .rcfg_reg_epoch       (mutant_rcfg_reg_epoch),
      .rcfg_reg_done        (mutant_rcfg_reg_done),
      .dec_reg_active_dmask (mutant_dec_reg_active_dmask),
      .dec_active_win       (mutant_dec_active_win),
      .dec_pipe_core_dmask  (mutant_dec_pipe_core_dmask),
      .dec_pipe_strict      (mutant_dec_pipe_strict),
      .rcfg_swp_start       (mutant_rcfg_swp_start),
      .rcfg_swp_scope       (mutant_rcfg_swp_scope),
      .rcfg_ing_req_close   (mutant_rcfg_ing_req_close),
      .rcfg_ing_drain_prio  (mutant_rcfg_ing_drain_prio),
      .rcfg_ing_hold        (mutant_rcfg_ing_hold),
      .rcfg_trk_range       (mutant_rcfg_trk_range),
      .rcfg_byp_hold        (mutant_rcfg_byp_hold),
      .rcfg_mem_wb_snap     (mutant_rcfg_mem_wb_snap),
      .rcfg_err_valid       (mutant_rcfg_err_valid),
      .rcfg_err             (mutant_rcfg_err)
  );

  // SAME OUTPUTS AFTER RESET
  p_same :
  assert property (@(posedge clk) !rst_n ||
      (gold_rcfg_reg_busy == mutant_rcfg_reg_busy) &&
      (gold_rcfg_reg_op == mutant_rcfg_reg_op) &&
      (gold_rcfg_reg_epoch == mutant_rcfg_reg_epoch) &&
      (gold_rcfg_reg_done == mutant_rcfg_reg_done) &&
      (gold_dec_reg_active_dmask == mutant_dec_reg_active_dmask) &&
      (gold_dec_active_win == mutant_dec_active_win) &&
      (gold_dec_pipe_core_dmask == mutant_dec_pipe_core_dmask) &&
      (gold_dec_pipe_strict == mutant_dec_pipe_strict) &&
      (gold_rcfg_swp_start == mutant_rcfg_swp_start) &&
      (gold_rcfg_swp_scope == mutant_rcfg_swp_scope) &&
      (gold_rcfg_ing_req_close == mutant_rcfg_ing_req_close) &&
      (gold_rcfg_ing_drain_prio == mutant_rcfg_ing_drain_prio) &&
      (gold_rcfg_ing_hold == mutant_rcfg_ing_hold) &&
      (gold_rcfg_trk_range == mutant_rcfg_trk_range) &&
      (gold_rcfg_byp_hold == mutant_rcfg_byp_hold) &&
      (gold_rcfg_mem_wb_snap == mutant_rcfg_mem_wb_snap) &&
      (gold_rcfg_err_valid == mutant_rcfg_err_valid) &&
      (gold_rcfg_err == mutant_rcfg_err));

endmodule
