// One snoop-filter bank of the home node.
module rwz_bank
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // INGRESS
    input  logic      ing_pipe_req_valid,
    input  ing_req_t  ing_pipe_req,
    output logic      pipe_ing_req_ready,
    input  logic      ing_pipe_rel_valid,
    input  ing_rel_t  ing_pipe_rel,
    output logic      pipe_ing_rel_ready,
    input  logic      ing_mem_wb_valid,
    input  wb_beat_t  ing_mem_wb,
    output logic      mem_ing_wb_ready,
    output wb_slot_t  mem_ing_wb_slot,
    input  logic      ing_snp_srsp_valid,
    input  ing_srsp_t ing_snp_srsp,
    output logic      snp_ing_srsp_ready,

    // DOMAIN POLICY
    input core_vec_t [NUM_CORES-1:0] dec_pipe_core_dmask,
    input logic                      dec_pipe_strict,

    // SWEEP WALKER
    input  logic                           swp_pipe_init_valid,
    input  row_idx_t                       swp_pipe_init_row,
    input  logic           [SUBARRAYS-1:0] swp_pipe_pass_valid,
    input  row_idx_t       [SUBARRAYS-1:0] swp_pipe_pass_row,
    input  logic           [SUBARRAYS-1:0] swp_pipe_pass_force,
    output logic           [SUBARRAYS-1:0] pipe_swp_pass_ready,
    input  swp_scope_t                     swp_pipe_scope,
    output logic                           pipe_swp_done_valid_s4,
    output swp_pass_done_t                 pipe_swp_done_s4,
    input  logic                           swp_trk_sweep_active,
    output logic                           trk_swp_bi_free,

    // RECONFIGURATION STATUS
    input  page_range_t [1:0] rcfg_trk_range,
    output logic              trk_rcfg_range_busy,
    output core_vec_t         trk_rcfg_req_cores,
    output core_vec_t         trk_rcfg_snp_cores,

    // ECC INJECTION
    input  logic         reg_pipe_inj_arm,
    input  sf_codeword_t reg_pipe_inj_mask,
    output logic         pipe_reg_inj_done,
    input  logic              reg_pipe_llc_inj_arm,
    input  llc_tag_codeword_t reg_pipe_llc_inj_mask,
    output logic              pipe_reg_llc_inj_done,
    input  logic              reg_llc_inj_arm,
    input  llc_codeword_t     reg_llc_inj_mask,
    output logic              llc_reg_inj_done,

    // SLICE CONTROL AND COUNTERS
    input  logic             reg_pipe_llc_alloc_dis,
    output llc_count_t [1:0] pipe_reg_llc_count_s4,
    input  logic             rcfg_mem_wb_snap,
    output logic             mem_rcfg_wb_snap_busy,

    // BYPASS PIECES
    output logic         trk_byp_wr_go_valid,
    output byp_go_t      trk_byp_wr_go,
    input  logic         byp_mem_wb_valid,
    input  byp_wb_beat_t byp_mem_wb,
    output logic         mem_byp_wb_ready,
    output logic         mem_byp_b_valid,
    output byp_bresp_t   mem_byp_b,
    output logic         mem_byp_r_valid,
    output byp_rbeat_t   mem_byp_r,

    // RESPONSE ROUTER
    output logic                         trk_rtr_rsp_valid,
    output rtr_rsp_req_t                 trk_rtr_rsp,
    input  logic                         rtr_trk_rsp_ready,
    input  core_vec_t                    rtr_trk_core_ready,
    input  logic                         rtr_trk_done_valid,
    input  trk_idx_t                     rtr_trk_done_entry,
    input  logic                         rtr_mem_ldb_rd_valid,
    input  trk_idx_t                     rtr_mem_ldb_rd_entry,
    output line_data_t                   mem_rtr_ldb_rdata,
    output logic         [          1:0] pipe_rtr_relcomp_valid_s4,
    output rtr_relcomp_t [          1:0] pipe_rtr_relcomp_s4,
    output logic         [NUM_CORES-1:0] snp_rtr_snp_valid,
    output core_snp_t    [NUM_CORES-1:0] snp_rtr_snp,
    input  logic         [NUM_CORES-1:0] rtr_snp_snp_ready,

    // AXI4 MASTER
    output logic [   MEM_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   MEM_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    output logic [   MEM_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [   MEM_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,

    // ERRORS
    output logic       [BANK_ERR_SOURCES-1:0] bank_err_valid,
    output err_event_t [BANK_ERR_SOURCES-1:0] bank_err,
    output logic           [LLC_ERR_SOURCES-1:0] bank_llc_err_valid,
    output llc_err_event_t [LLC_ERR_SOURCES-1:0] bank_llc_err
);

  localparam int unsigned ERR_SNP = PIPE_ERR_SOURCES;
  localparam int unsigned ERR_MEM = PIPE_ERR_SOURCES + 1;

  // PIPELINE AND TRACKER
  logic         trk_pipe_credit;
  trk_idx_t     trk_pipe_alloc_entry;
  logic         pipe_trk_alloc_valid;
  trk_alloc_t   pipe_trk_alloc;
  logic         trk_pipe_replay_valid;
  trk_replay_t  trk_pipe_replay;
  logic         pipe_trk_replay_ready;
  logic         pipe_trk_search_valid_s1;
  trk_search_t  pipe_trk_search_s1;
  logic         trk_pipe_hazard_s3;
  logic         trk_pipe_bi_avail_s3;
  logic         pipe_trk_update_valid_s4;
  trk_update_t  pipe_trk_update_s4;
  logic         pipe_trk_search2_valid_s1;
  trk_search_t  pipe_trk_search2_s1;
  logic         pipe_trk_update2_valid_s4;
  trk_update_t  pipe_trk_update2_s4;
  logic         trk_pipe_swp_bi_avail_s3;

  // TRACKER AND SNOOP ENGINE
  logic         trk_snp_alloc_valid;
  trk_idx_t     trk_snp_alloc_entry;
  logic         trk_snp_start_valid;
  snp_start_t   trk_snp_start;
  logic      [1:0] trk_snp_relseen_valid;
  trk_vec_t  [1:0] trk_snp_relseen_entries;
  core_idx_t [1:0] trk_snp_relseen_core;
  logic         snp_trk_done_valid;
  snp_done_t    snp_trk_done;

  // MEMORY MASTER
  logic         pipe_mem_rd_valid_s3;
  mem_rd_req_t  pipe_mem_rd_s3;
  logic         trk_mem_rd_valid;
  mem_rd_req_t  trk_mem_rd;
  logic         mem_trk_rd_ready;
  logic         mem_trk_rd_done_valid;
  mem_rd_done_t mem_trk_rd_done;
  logic         snp_mem_ldb_valid;
  ldb_wr_t      snp_mem_ldb;
  logic         snp_mem_wb_valid;
  wb_beat_t     snp_mem_wb;
  logic         mem_snp_wb_ready;
  logic         mem_trk_byp_wr_done_valid;
  trk_idx_t     mem_trk_byp_wr_done_entry;

  // SLICE
  llc_way_vec_t   trk_pipe_llc_pinned_s3;
  llc_way_vec_t   trk_pipe_llc_pinned2_s3;
  logic           trk_pipe_llc_active_s3;
  logic           trk_pipe_llc_active2_s3;
  trk_idx_t       trk_pipe_bi_entry_s4;
  trk_idx_t       trk_pipe_swp_bi_entry_s4;
  llc_pool_cnt_t  [SUBARRAYS-1:0] pipe_llc_pool_take_a;
  logic           [SUBARRAYS-1:0] llc_pipe_pool_ready;
  logic           [LLC_HOLD_PORTS-1:0] pipe_llc_hold_valid_s3;
  llc_data_hold_t [LLC_HOLD_PORTS-1:0] pipe_llc_hold_s3;
  llc_pool_cnt_t  [SUBARRAYS-1:0] pipe_llc_pool_give_s4;
  logic           [SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_valid_s4;
  llc_data_op_t   [SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_s4;
  logic           trk_llc_join_valid;
  llc_data_join_t trk_llc_join;
  logic           [SUBARRAYS-1:0] llc_trk_rd_done_valid;
  llc_data_done_t [SUBARRAYS-1:0] llc_trk_rd_done;
  logic           [SUBARRAYS-1:0] llc_trk_wr_done_valid;
  llc_data_done_t [SUBARRAYS-1:0] llc_trk_wr_done;
  logic           mem_llc_r_valid;
  llc_r_beat_t    mem_llc_r;
  logic           llc_mem_r_ready;
  logic           llc_mem_ldb_valid;
  llc_ldb_wr_t    llc_mem_ldb;
  logic           mem_llc_ldb_ready;
  logic           llc_mem_wb_rd_valid;
  wb_slot_t       llc_mem_wb_rd_slot;
  logic           mem_llc_wb_rd_ready;
  line_data_t     mem_llc_wb_rd_data;
  line_strb_t     mem_llc_wb_rd_strb;
  logic           llc_mem_wb_wr_valid;
  llc_wb_wr_t     llc_mem_wb_wr;
  logic           mem_llc_wb_wr_ready;
  logic           [1:0] mem_pipe_wb_free;
  wb_slot_t       [1:0] mem_pipe_wb_slot;
  logic           [1:0] pipe_mem_wb_may_take_s3;
  logic           [1:0] pipe_mem_wb_take_valid_s3;
  wb_take_t       [1:0] pipe_mem_wb_take_s3;
  logic           [1:0] pipe_mem_wb_join_valid_s3;
  wb_join_t       [1:0] pipe_mem_wb_join_s3;
  logic           [1:0] mem_trk_wb_kept_valid;
  wb_kept_t       [1:0] mem_trk_wb_kept;
  logic           [SUBARRAYS-1:0] llc_err_valid;
  llc_data_err_t  [SUBARRAYS-1:0] llc_err;

  rwz_sf_pipe #(
      .BANK(BANK)
  ) u_sf_pipe (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_pipe_req_valid       (ing_pipe_req_valid),
      .ing_pipe_req             (ing_pipe_req),
      .pipe_ing_req_ready       (pipe_ing_req_ready),
      .ing_pipe_rel_valid       (ing_pipe_rel_valid),
      .ing_pipe_rel             (ing_pipe_rel),
      .pipe_ing_rel_ready       (pipe_ing_rel_ready),
      .trk_pipe_replay_valid    (trk_pipe_replay_valid),
      .trk_pipe_replay          (trk_pipe_replay),
      .pipe_trk_replay_ready    (pipe_trk_replay_ready),
      .trk_pipe_credit          (trk_pipe_credit),
      .trk_pipe_alloc_entry     (trk_pipe_alloc_entry),
      .pipe_trk_alloc_valid     (pipe_trk_alloc_valid),
      .pipe_trk_alloc           (pipe_trk_alloc),
      .dec_pipe_core_dmask      (dec_pipe_core_dmask),
      .dec_pipe_strict          (dec_pipe_strict),
      .pipe_trk_search_valid_s1 (pipe_trk_search_valid_s1),
      .pipe_trk_search_s1       (pipe_trk_search_s1),
      .trk_pipe_hazard_s3       (trk_pipe_hazard_s3),
      .trk_pipe_bi_avail_s3     (trk_pipe_bi_avail_s3),
      .pipe_trk_update_valid_s4 (pipe_trk_update_valid_s4),
      .pipe_trk_update_s4       (pipe_trk_update_s4),
      .pipe_mem_rd_valid_s3     (pipe_mem_rd_valid_s3),
      .pipe_mem_rd_s3           (pipe_mem_rd_s3),
      .pipe_rtr_relcomp_valid_s4(pipe_rtr_relcomp_valid_s4),
      .pipe_rtr_relcomp_s4      (pipe_rtr_relcomp_s4),
      .pipe_trk_search2_valid_s1(pipe_trk_search2_valid_s1),
      .pipe_trk_search2_s1      (pipe_trk_search2_s1),
      .pipe_trk_update2_valid_s4(pipe_trk_update2_valid_s4),
      .pipe_trk_update2_s4      (pipe_trk_update2_s4),
      .trk_pipe_swp_bi_avail_s3 (trk_pipe_swp_bi_avail_s3),
      .swp_pipe_init_valid      (swp_pipe_init_valid),
      .swp_pipe_init_row        (swp_pipe_init_row),
      .swp_pipe_pass_valid      (swp_pipe_pass_valid),
      .swp_pipe_pass_row        (swp_pipe_pass_row),
      .swp_pipe_pass_force      (swp_pipe_pass_force),
      .pipe_swp_pass_ready      (pipe_swp_pass_ready),
      .swp_pipe_scope           (swp_pipe_scope),
      .pipe_swp_done_valid_s4   (pipe_swp_done_valid_s4),
      .pipe_swp_done_s4         (pipe_swp_done_s4),
      .reg_pipe_inj_arm         (reg_pipe_inj_arm),
      .reg_pipe_inj_mask        (reg_pipe_inj_mask),
      .pipe_reg_inj_done        (pipe_reg_inj_done),
      .pipe_err_valid           (bank_err_valid[PIPE_ERR_SOURCES-1:0]),
      .pipe_err                 (bank_err[PIPE_ERR_SOURCES-1:0]),
      .trk_pipe_llc_pinned_s3   (trk_pipe_llc_pinned_s3),
      .trk_pipe_llc_pinned2_s3  (trk_pipe_llc_pinned2_s3),
      .trk_pipe_llc_active_s3   (trk_pipe_llc_active_s3),
      .trk_pipe_llc_active2_s3  (trk_pipe_llc_active2_s3),
      .trk_pipe_bi_entry_s4     (trk_pipe_bi_entry_s4),
      .trk_pipe_swp_bi_entry_s4 (trk_pipe_swp_bi_entry_s4),
      .pipe_llc_pool_take_a     (pipe_llc_pool_take_a),
      .llc_pipe_pool_ready      (llc_pipe_pool_ready),
      .pipe_llc_hold_valid_s3   (pipe_llc_hold_valid_s3),
      .pipe_llc_hold_s3         (pipe_llc_hold_s3),
      .pipe_llc_pool_give_s4    (pipe_llc_pool_give_s4),
      .pipe_llc_push_valid_s4   (pipe_llc_push_valid_s4),
      .pipe_llc_push_s4         (pipe_llc_push_s4),
      .mem_pipe_wb_free         (mem_pipe_wb_free),
      .mem_pipe_wb_slot         (mem_pipe_wb_slot),
      .pipe_mem_wb_may_take_s3  (pipe_mem_wb_may_take_s3),
      .pipe_mem_wb_take_valid_s3(pipe_mem_wb_take_valid_s3),
      .pipe_mem_wb_take_s3      (pipe_mem_wb_take_s3),
      .pipe_mem_wb_join_valid_s3(pipe_mem_wb_join_valid_s3),
      .pipe_mem_wb_join_s3      (pipe_mem_wb_join_s3),
      .reg_pipe_llc_alloc_dis   (reg_pipe_llc_alloc_dis),
      .pipe_reg_llc_count_s4    (pipe_reg_llc_count_s4),
      .reg_pipe_llc_inj_arm     (reg_pipe_llc_inj_arm),
      .reg_pipe_llc_inj_mask    (reg_pipe_llc_inj_mask),
      .pipe_reg_llc_inj_done    (pipe_reg_llc_inj_done),
      .pipe_llc_err_valid       (bank_llc_err_valid[LLC_TAG_ERR_SOURCES-1:0]),
      .pipe_llc_err             (bank_llc_err[LLC_TAG_ERR_SOURCES-1:0])
  );

  rwz_trk u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .trk_pipe_credit         (trk_pipe_credit),
      .trk_pipe_alloc_entry    (trk_pipe_alloc_entry),
      .pipe_trk_alloc_valid    (pipe_trk_alloc_valid),
      .pipe_trk_alloc          (pipe_trk_alloc),
      .trk_pipe_replay_valid   (trk_pipe_replay_valid),
      .trk_pipe_replay         (trk_pipe_replay),
      .pipe_trk_replay_ready   (pipe_trk_replay_ready),
      .pipe_trk_search_valid_s1(pipe_trk_search_valid_s1),
      .pipe_trk_search_s1      (pipe_trk_search_s1),
      .trk_pipe_hazard_s3      (trk_pipe_hazard_s3),
      .trk_pipe_bi_avail_s3    (trk_pipe_bi_avail_s3),
      .pipe_trk_update_valid_s4(pipe_trk_update_valid_s4),
      .pipe_trk_update_s4      (pipe_trk_update_s4),
      .pipe_trk_search2_valid_s1(pipe_trk_search2_valid_s1),
      .pipe_trk_search2_s1      (pipe_trk_search2_s1),
      .pipe_trk_update2_valid_s4(pipe_trk_update2_valid_s4),
      .pipe_trk_update2_s4      (pipe_trk_update2_s4),
      .trk_pipe_swp_bi_avail_s3 (trk_pipe_swp_bi_avail_s3),
      .trk_snp_alloc_valid     (trk_snp_alloc_valid),
      .trk_snp_alloc_entry     (trk_snp_alloc_entry),
      .trk_snp_start_valid     (trk_snp_start_valid),
      .trk_snp_start           (trk_snp_start),
      .trk_snp_relseen_valid   (trk_snp_relseen_valid),
      .trk_snp_relseen_entries (trk_snp_relseen_entries),
      .trk_snp_relseen_core    (trk_snp_relseen_core),
      .snp_trk_done_valid      (snp_trk_done_valid),
      .snp_trk_done            (snp_trk_done),
      .trk_mem_rd_valid        (trk_mem_rd_valid),
      .trk_mem_rd              (trk_mem_rd),
      .mem_trk_rd_ready        (mem_trk_rd_ready),
      .mem_trk_rd_done_valid   (mem_trk_rd_done_valid),
      .mem_trk_rd_done         (mem_trk_rd_done),
      .trk_rtr_rsp_valid       (trk_rtr_rsp_valid),
      .trk_rtr_rsp             (trk_rtr_rsp),
      .rtr_trk_rsp_ready       (rtr_trk_rsp_ready),
      .rtr_trk_core_ready      (rtr_trk_core_ready),
      .rtr_trk_done_valid      (rtr_trk_done_valid),
      .rtr_trk_done_entry      (rtr_trk_done_entry),
      .trk_byp_wr_go_valid     (trk_byp_wr_go_valid),
      .trk_byp_wr_go           (trk_byp_wr_go),
      .mem_trk_byp_wr_done_valid(mem_trk_byp_wr_done_valid),
      .mem_trk_byp_wr_done_entry(mem_trk_byp_wr_done_entry),
      .swp_trk_sweep_active    (swp_trk_sweep_active),
      .trk_swp_bi_free         (trk_swp_bi_free),
      .rcfg_trk_range          (rcfg_trk_range),
      .trk_rcfg_range_busy     (trk_rcfg_range_busy),
      .trk_rcfg_req_cores      (trk_rcfg_req_cores),
      .trk_rcfg_snp_cores      (trk_rcfg_snp_cores),
      .trk_pipe_llc_pinned_s3  (trk_pipe_llc_pinned_s3),
      .trk_pipe_llc_pinned2_s3 (trk_pipe_llc_pinned2_s3),
      .trk_pipe_llc_active_s3  (trk_pipe_llc_active_s3),
      .trk_pipe_llc_active2_s3 (trk_pipe_llc_active2_s3),
      .trk_pipe_bi_entry_s4    (trk_pipe_bi_entry_s4),
      .trk_pipe_swp_bi_entry_s4(trk_pipe_swp_bi_entry_s4),
      .llc_trk_rd_done_valid   (llc_trk_rd_done_valid),
      .llc_trk_rd_done         (llc_trk_rd_done),
      .llc_trk_wr_done_valid   (llc_trk_wr_done_valid),
      .llc_trk_wr_done         (llc_trk_wr_done),
      .llc_trk_ldb_valid       (llc_mem_ldb_valid && mem_llc_ldb_ready),
      .llc_trk_ldb_entry       (llc_mem_ldb.entry),
      .llc_trk_ldb_err         (llc_mem_ldb.err),
      .trk_llc_join_valid      (trk_llc_join_valid),
      .trk_llc_join            (trk_llc_join),
      .mem_trk_wb_kept_valid   (mem_trk_wb_kept_valid),
      .mem_trk_wb_kept         (mem_trk_wb_kept)
  );

  rwz_snp_eng #(
      .BANK(BANK)
  ) u_snp_eng (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_snp_alloc_valid    (trk_snp_alloc_valid),
      .trk_snp_alloc_entry    (trk_snp_alloc_entry),
      .trk_snp_start_valid    (trk_snp_start_valid),
      .trk_snp_start          (trk_snp_start),
      .trk_snp_relseen_valid  (trk_snp_relseen_valid),
      .trk_snp_relseen_entries(trk_snp_relseen_entries),
      .trk_snp_relseen_core   (trk_snp_relseen_core),
      .snp_trk_done_valid     (snp_trk_done_valid),
      .snp_trk_done           (snp_trk_done),
      .snp_rtr_snp_valid      (snp_rtr_snp_valid),
      .snp_rtr_snp            (snp_rtr_snp),
      .rtr_snp_snp_ready      (rtr_snp_snp_ready),
      .ing_snp_srsp_valid     (ing_snp_srsp_valid),
      .ing_snp_srsp           (ing_snp_srsp),
      .snp_ing_srsp_ready     (snp_ing_srsp_ready),
      .snp_mem_ldb_valid      (snp_mem_ldb_valid),
      .snp_mem_ldb            (snp_mem_ldb),
      .snp_mem_wb_valid       (snp_mem_wb_valid),
      .snp_mem_wb             (snp_mem_wb),
      .mem_snp_wb_ready       (mem_snp_wb_ready),
      .snp_err_valid          (bank_err_valid[ERR_SNP]),
      .snp_err                (bank_err[ERR_SNP])
  );

  rwz_mem_master #(
      .BANK(BANK)
  ) u_mem_master (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_mem_rd_valid_s3 (pipe_mem_rd_valid_s3),
      .pipe_mem_rd_s3       (pipe_mem_rd_s3),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done      (mem_trk_rd_done),
      .ing_mem_wb_valid     (ing_mem_wb_valid),
      .ing_mem_wb           (ing_mem_wb),
      .mem_ing_wb_ready     (mem_ing_wb_ready),
      .mem_ing_wb_slot      (mem_ing_wb_slot),
      .snp_mem_wb_valid     (snp_mem_wb_valid),
      .snp_mem_wb           (snp_mem_wb),
      .mem_snp_wb_ready     (mem_snp_wb_ready),
      .byp_mem_wb_valid     (byp_mem_wb_valid),
      .byp_mem_wb           (byp_mem_wb),
      .mem_byp_wb_ready     (mem_byp_wb_ready),
      .mem_trk_byp_wr_done_valid(mem_trk_byp_wr_done_valid),
      .mem_trk_byp_wr_done_entry(mem_trk_byp_wr_done_entry),
      .mem_byp_b_valid      (mem_byp_b_valid),
      .mem_byp_b            (mem_byp_b),
      .mem_byp_r_valid      (mem_byp_r_valid),
      .mem_byp_r            (mem_byp_r),
      .mem_pipe_wb_free     (mem_pipe_wb_free),
      .mem_pipe_wb_slot     (mem_pipe_wb_slot),
      .pipe_mem_wb_may_take_s3(pipe_mem_wb_may_take_s3),
      .pipe_mem_wb_take_valid_s3(pipe_mem_wb_take_valid_s3),
      .pipe_mem_wb_take_s3(pipe_mem_wb_take_s3),
      .pipe_mem_wb_join_valid_s3(pipe_mem_wb_join_valid_s3),
      .pipe_mem_wb_join_s3  (pipe_mem_wb_join_s3),
      .mem_trk_wb_kept_valid(mem_trk_wb_kept_valid),
      .mem_trk_wb_kept      (mem_trk_wb_kept),
      .mem_llc_r_valid      (mem_llc_r_valid),
      .mem_llc_r            (mem_llc_r),
      .llc_mem_r_ready(llc_mem_r_ready),
      .llc_mem_ldb_valid(llc_mem_ldb_valid),
      .llc_mem_ldb(llc_mem_ldb),
      .mem_llc_ldb_ready    (mem_llc_ldb_ready),
      .llc_mem_wb_rd_valid(llc_mem_wb_rd_valid),
      .llc_mem_wb_rd_slot(llc_mem_wb_rd_slot),
      .mem_llc_wb_rd_ready  (mem_llc_wb_rd_ready),
      .mem_llc_wb_rd_data   (mem_llc_wb_rd_data),
      .mem_llc_wb_rd_strb   (mem_llc_wb_rd_strb),
      .llc_mem_wb_wr_valid(llc_mem_wb_wr_valid),
      .llc_mem_wb_wr(llc_mem_wb_wr),
      .mem_llc_wb_wr_ready  (mem_llc_wb_wr_ready),
      .llc_mem_rd_done_valid(llc_trk_rd_done_valid),
      .llc_mem_rd_done(llc_trk_rd_done),
      .llc_mem_wr_done_valid(llc_trk_wr_done_valid),
      .llc_mem_wr_done(llc_trk_wr_done),
      .rcfg_mem_wb_snap(rcfg_mem_wb_snap),
      .mem_rcfg_wb_snap_busy(mem_rcfg_wb_snap_busy),
      .snp_mem_ldb_valid    (snp_mem_ldb_valid),
      .snp_mem_ldb          (snp_mem_ldb),
      .rtr_mem_ldb_rd_valid (rtr_mem_ldb_rd_valid),
      .rtr_mem_ldb_rd_entry (rtr_mem_ldb_rd_entry),
      .mem_rtr_ldb_rdata    (mem_rtr_ldb_rdata),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .mem_err_valid        (bank_err_valid[ERR_MEM+:MEM_ERR_SOURCES]),
      .mem_err              (bank_err[ERR_MEM+:MEM_ERR_SOURCES])
  );

  rwz_llc_data #(
      .HOLD_PORTS(LLC_HOLD_PORTS)
  ) u_llc_data (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_llc_pool_take_a  (pipe_llc_pool_take_a),
      .llc_pipe_pool_ready   (llc_pipe_pool_ready),
      .pipe_llc_hold_valid_s3(pipe_llc_hold_valid_s3),
      .pipe_llc_hold_s3      (pipe_llc_hold_s3),
      .pipe_llc_pool_give_s4 (pipe_llc_pool_give_s4),
      .pipe_llc_push_valid_s4(pipe_llc_push_valid_s4),
      .pipe_llc_push_s4      (pipe_llc_push_s4),
      .trk_llc_join_valid    (trk_llc_join_valid),
      .trk_llc_join          (trk_llc_join),
      .llc_trk_rd_done_valid (llc_trk_rd_done_valid),
      .llc_trk_rd_done       (llc_trk_rd_done),
      .llc_trk_wr_done_valid (llc_trk_wr_done_valid),
      .llc_trk_wr_done       (llc_trk_wr_done),
      .mem_llc_r_valid       (mem_llc_r_valid),
      .mem_llc_r             (mem_llc_r),
      .llc_mem_r_ready       (llc_mem_r_ready),
      .llc_mem_ldb_valid     (llc_mem_ldb_valid),
      .llc_mem_ldb           (llc_mem_ldb),
      .mem_llc_ldb_ready     (mem_llc_ldb_ready),
      .llc_mem_wb_rd_valid   (llc_mem_wb_rd_valid),
      .llc_mem_wb_rd_slot    (llc_mem_wb_rd_slot),
      .mem_llc_wb_rd_ready   (mem_llc_wb_rd_ready),
      .mem_llc_wb_rd_data    (mem_llc_wb_rd_data),
      .mem_llc_wb_rd_strb    (mem_llc_wb_rd_strb),
      .llc_mem_wb_wr_valid   (llc_mem_wb_wr_valid),
      .llc_mem_wb_wr         (llc_mem_wb_wr),
      .mem_llc_wb_wr_ready   (mem_llc_wb_wr_ready),
      .reg_llc_inj_arm       (reg_llc_inj_arm),
      .reg_llc_inj_mask      (reg_llc_inj_mask),
      .llc_reg_inj_done      (llc_reg_inj_done),
      .llc_err_valid         (llc_err_valid),
      .llc_err               (llc_err)
  );

  // DATA ERRORS
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_llc_err
    assign bank_llc_err_valid[LLC_TAG_ERR_SOURCES+sub] = llc_err_valid[sub];
    assign bank_llc_err[LLC_TAG_ERR_SOURCES+sub] = '{
            cls: llc_err[sub].uncorrected ? LLC_ERR_DATA_UNCORRECTED : LLC_ERR_DATA_CORRECTED,
            count: LLC_ERR_COUNT_W'(1),
            bank: BANK,
            line: {llc_err[sub].tag, llc_err[sub].set, BANK},
            way: llc_err[sub].way,
            word: llc_err[sub].word,
            syndrome: llc_err[sub].syndrome
        };
  end

endmodule
