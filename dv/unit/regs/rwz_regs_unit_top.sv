// Register block and decode unit joined for the unit testbench.
module rwz_regs_unit_top
  import rwz_pkg::*;
#(
    parameter int unsigned NUM_ERR_SOURCES = 19
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [             2:0] apb_pprot,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    node_irq,

    // RECONFIGURATION ENGINE STAND-IN
    output logic                      reg_rcfg_cmd_valid,
    output rcfg_cmd_t                 reg_rcfg_cmd,
    input  logic                      rcfg_reg_busy,
    input  rcfg_op_e                  rcfg_reg_op,
    input  logic        [EPOCH_W-1:0] rcfg_reg_epoch,
    input  logic                      rcfg_reg_done,
    input  logic                      swp_reg_init_busy,
    input  logic                      rcfg_dec_swap_dmask,
    input  logic                      rcfg_dec_win_copy_valid,
    input  window_idx_t               rcfg_dec_win_copy_idx,

    // ERROR EVENTS
    input logic       [NUM_ERR_SOURCES-1:0] src_reg_err_valid,
    input err_event_t [NUM_ERR_SOURCES-1:0] src_reg_err,

    // ECC INJECTION
    output logic         [NUM_BANKS-1:0] reg_pipe_inj_arm,
    output sf_codeword_t                 reg_pipe_inj_mask,
    input  logic         [NUM_BANKS-1:0] pipe_reg_inj_done,

    // LAST-LEVEL CACHE
    output logic                                                   reg_pipe_llc_alloc_dis,
    input  llc_count_t        [NUM_BANKS-1:0][                1:0] pipe_reg_llc_count_s4,
    input  logic              [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err_valid,
    input  llc_err_event_t    [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err,
    output logic              [NUM_BANKS-1:0]                      reg_pipe_llc_inj_arm,
    output llc_tag_codeword_t                                      reg_pipe_llc_inj_mask,
    input  logic              [NUM_BANKS-1:0]                      pipe_reg_llc_inj_done,
    output logic              [NUM_BANKS-1:0]                      reg_llc_inj_arm,
    output llc_codeword_t                                          reg_llc_inj_mask,
    input  logic              [NUM_BANKS-1:0]                      llc_reg_inj_done,

    // SETS, for the checks
    output core_vec_t [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    output win_t      [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    output core_vec_t [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    output win_t      [NUM_WINDOWS-1:0] dec_active_win,
    output core_vec_t [  NUM_CORES-1:0] dec_pipe_core_dmask,
    output logic                        dec_pipe_strict
);

  logic reg_dec_strict;

  rwz_regs #(
      .NUM_ERR_SOURCES(NUM_ERR_SOURCES)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_pprot             (apb_pprot),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pready            (apb_pready),
      .apb_prdata            (apb_prdata),
      .apb_pslverr           (apb_pslverr),
      .node_irq              (node_irq),
      .reg_dec_shadow_dmask  (reg_dec_shadow_dmask),
      .reg_dec_shadow_win    (reg_dec_shadow_win),
      .reg_dec_strict        (reg_dec_strict),
      .dec_reg_active_dmask  (dec_reg_active_dmask),
      .dec_active_win        (dec_active_win),
      .reg_rcfg_cmd_valid    (reg_rcfg_cmd_valid),
      .reg_rcfg_cmd          (reg_rcfg_cmd),
      .rcfg_reg_busy         (rcfg_reg_busy),
      .rcfg_reg_op           (rcfg_reg_op),
      .rcfg_reg_epoch        (rcfg_reg_epoch),
      .rcfg_reg_done         (rcfg_reg_done),
      .swp_reg_init_busy     (swp_reg_init_busy),
      .src_reg_err_valid     (src_reg_err_valid),
      .src_reg_err           (src_reg_err),
      .reg_pipe_inj_arm      (reg_pipe_inj_arm),
      .reg_pipe_inj_mask     (reg_pipe_inj_mask),
      .pipe_reg_inj_done     (pipe_reg_inj_done),
      .reg_pipe_llc_alloc_dis(reg_pipe_llc_alloc_dis),
      .pipe_reg_llc_count_s4 (pipe_reg_llc_count_s4),
      .bank_llc_err_valid    (bank_llc_err_valid),
      .bank_llc_err          (bank_llc_err),
      .reg_pipe_llc_inj_arm  (reg_pipe_llc_inj_arm),
      .reg_pipe_llc_inj_mask (reg_pipe_llc_inj_mask),
      .pipe_reg_llc_inj_done (pipe_reg_llc_inj_done),
      .reg_llc_inj_arm       (reg_llc_inj_arm),
      .reg_llc_inj_mask      (reg_llc_inj_mask),
      .llc_reg_inj_done      (llc_reg_inj_done)
  );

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

endmodule
