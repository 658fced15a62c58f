// Top level of the Ruwenzori-SF home node.
module rwz_top
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
    output logic       [NUM_CORES-1:0] node_core_snp_valid,
    input  logic       [NUM_CORES-1:0] core_node_snp_ready,
    output core_snp_t  [NUM_CORES-1:0] node_core_snp,
    output logic       [NUM_CORES-1:0] node_core_rsp_valid,
    input  logic       [NUM_CORES-1:0] core_node_rsp_ready,
    output core_rsp_t  [NUM_CORES-1:0] node_core_rsp,

    // BYPASS AXI4 SLAVE
    input  logic [   BYP_ID_W-1:0] byp_awid,
    input  logic [ AXI_ADDR_W-1:0] byp_awaddr,
    input  logic [  AXI_LEN_W-1:0] byp_awlen,
    input  logic [ AXI_SIZE_W-1:0] byp_awsize,
    input  logic [AXI_BURST_W-1:0] byp_awburst,
    input  logic                   byp_awvalid,
    output logic                   byp_awready,
    input  logic [ AXI_DATA_W-1:0] byp_wdata,
    input  logic [ AXI_STRB_W-1:0] byp_wstrb,
    input  logic                   byp_wlast,
    input  logic                   byp_wvalid,
    output logic                   byp_wready,
    output logic [   BYP_ID_W-1:0] byp_bid,
    output logic [ AXI_RESP_W-1:0] byp_bresp,
    output logic                   byp_bvalid,
    input  logic                   byp_bready,
    input  logic [   BYP_ID_W-1:0] byp_arid,
    input  logic [ AXI_ADDR_W-1:0] byp_araddr,
    input  logic [  AXI_LEN_W-1:0] byp_arlen,
    input  logic [ AXI_SIZE_W-1:0] byp_arsize,
    input  logic [AXI_BURST_W-1:0] byp_arburst,
    input  logic                   byp_arvalid,
    output logic                   byp_arready,
    output logic [   BYP_ID_W-1:0] byp_rid,
    output logic [ AXI_DATA_W-1:0] byp_rdata,
    output logic [ AXI_RESP_W-1:0] byp_rresp,
    output logic                   byp_rlast,
    output logic                   byp_rvalid,
    input  logic                   byp_rready,

    // MEMORY AXI4 MASTER, BANK 0
    output logic [   MEM_ID_W-1:0] mem0_awid,
    output logic [ AXI_ADDR_W-1:0] mem0_awaddr,
    output logic [  AXI_LEN_W-1:0] mem0_awlen,
    output logic [ AXI_SIZE_W-1:0] mem0_awsize,
    output logic [AXI_BURST_W-1:0] mem0_awburst,
    output logic                   mem0_awvalid,
    input  logic                   mem0_awready,
    output logic [ AXI_DATA_W-1:0] mem0_wdata,
    output logic [ AXI_STRB_W-1:0] mem0_wstrb,
    output logic                   mem0_wlast,
    output logic                   mem0_wvalid,
    input  logic                   mem0_wready,
    input  logic [   MEM_ID_W-1:0] mem0_bid,
    input  logic [ AXI_RESP_W-1:0] mem0_bresp,
    input  logic                   mem0_bvalid,
    output logic                   mem0_bready,
    output logic [   MEM_ID_W-1:0] mem0_arid,
    output logic [ AXI_ADDR_W-1:0] mem0_araddr,
    output logic [  AXI_LEN_W-1:0] mem0_arlen,
    output logic [ AXI_SIZE_W-1:0] mem0_arsize,
    output logic [AXI_BURST_W-1:0] mem0_arburst,
    output logic                   mem0_arvalid,
    input  logic                   mem0_arready,
    input  logic [   MEM_ID_W-1:0] mem0_rid,
    input  logic [ AXI_DATA_W-1:0] mem0_rdata,
    input  logic [ AXI_RESP_W-1:0] mem0_rresp,
    input  logic                   mem0_rlast,
    input  logic                   mem0_rvalid,
    output logic                   mem0_rready,

    // MEMORY AXI4 MASTER, BANK 1
    output logic [   MEM_ID_W-1:0] mem1_awid,
    output logic [ AXI_ADDR_W-1:0] mem1_awaddr,
    output logic [  AXI_LEN_W-1:0] mem1_awlen,
    output logic [ AXI_SIZE_W-1:0] mem1_awsize,
    output logic [AXI_BURST_W-1:0] mem1_awburst,
    output logic                   mem1_awvalid,
    input  logic                   mem1_awready,
    output logic [ AXI_DATA_W-1:0] mem1_wdata,
    output logic [ AXI_STRB_W-1:0] mem1_wstrb,
    output logic                   mem1_wlast,
    output logic                   mem1_wvalid,
    input  logic                   mem1_wready,
    input  logic [   MEM_ID_W-1:0] mem1_bid,
    input  logic [ AXI_RESP_W-1:0] mem1_bresp,
    input  logic                   mem1_bvalid,
    output logic                   mem1_bready,
    output logic [   MEM_ID_W-1:0] mem1_arid,
    output logic [ AXI_ADDR_W-1:0] mem1_araddr,
    output logic [  AXI_LEN_W-1:0] mem1_arlen,
    output logic [ AXI_SIZE_W-1:0] mem1_arsize,
    output logic [AXI_BURST_W-1:0] mem1_arburst,
    output logic                   mem1_arvalid,
    input  logic                   mem1_arready,
    input  logic [   MEM_ID_W-1:0] mem1_rid,
    input  logic [ AXI_DATA_W-1:0] mem1_rdata,
    input  logic [ AXI_RESP_W-1:0] mem1_rresp,
    input  logic                   mem1_rlast,
    input  logic                   mem1_rvalid,
    output logic                   mem1_rready,

    // APB4 REGISTERS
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

    // INTERRUPT
    output logic node_irq
);

  localparam int unsigned ERR_ING = NUM_BANKS * BANK_ERR_SOURCES;
  localparam int unsigned ERR_BYP = ERR_ING + 1;
  localparam int unsigned ERR_RCFG = ERR_ING + 2;
  localparam int unsigned NUM_ERR_SOURCES = ERR_RCFG + 1;

  logic                                           rst_sync_n;

  // SWEEP WALKER
  logic                                           swp_pipe_init_valid;
  row_idx_t                                       swp_pipe_init_row;
  logic                                           swp_init_done;
  logic         [  NUM_BANKS-1:0][ SUBARRAYS-1:0] swp_pipe_pass_valid;
  row_idx_t     [  NUM_BANKS-1:0][ SUBARRAYS-1:0] swp_pipe_pass_row;
  logic         [  NUM_BANKS-1:0][ SUBARRAYS-1:0] swp_pipe_pass_force;
  logic         [  NUM_BANKS-1:0][ SUBARRAYS-1:0] pipe_swp_pass_ready;
  swp_scope_t                                     swp_pipe_scope;
  logic         [  NUM_BANKS-1:0]                 pipe_swp_done_valid_s4;
  swp_pass_done_t [NUM_BANKS-1:0]                 pipe_swp_done_s4;
  logic         [  NUM_BANKS-1:0]                 trk_swp_bi_free;

  // REGISTERS, DOMAIN POLICY AND RECONFIGURATION
  core_vec_t    [NUM_DOMAINS-1:0]                 reg_dec_shadow_dmask;
  win_t         [NUM_WINDOWS-1:0]                 reg_dec_shadow_win;
  logic                                           reg_dec_strict;
  core_vec_t    [NUM_DOMAINS-1:0]                 dec_reg_active_dmask;
  win_t         [NUM_WINDOWS-1:0]                 dec_active_win;
  core_vec_t    [  NUM_CORES-1:0]                 dec_pipe_core_dmask;
  logic                                           dec_pipe_strict;
  logic                                           reg_rcfg_cmd_valid;
  rcfg_cmd_t                                      reg_rcfg_cmd;
  logic                                           rcfg_reg_busy;
  rcfg_op_e                                       rcfg_reg_op;
  logic         [    EPOCH_W-1:0]                 rcfg_reg_epoch;
  logic                                           rcfg_reg_done;
  logic                                           rcfg_dec_swap_dmask;
  logic                                           rcfg_dec_win_copy_valid;
  window_idx_t                                    rcfg_dec_win_copy_idx;
  logic                                           rcfg_swp_start;
  swp_scope_t                                     rcfg_swp_scope;
  logic                                           swp_rcfg_done;
  logic                                           swp_trk_sweep_active;
  core_vec_t                                      rcfg_ing_req_close;
  core_vec_t                                      rcfg_ing_drain_prio;
  page_range_t  [            1:0]                 rcfg_ing_hold;
  core_vec_t                                      ing_rcfg_queued_cores;
  page_range_t  [            1:0]                 rcfg_trk_range;
  logic         [  NUM_BANKS-1:0]                 trk_rcfg_range_busy;
  core_vec_t    [  NUM_BANKS-1:0]                 trk_rcfg_req_cores;
  core_vec_t    [  NUM_BANKS-1:0]                 trk_rcfg_snp_cores;
  page_range_t  [            1:0]                 rcfg_byp_hold;
  logic         [NUM_WINDOWS-1:0]                 byp_rcfg_win_busy;
  logic         [  NUM_BANKS-1:0]                 reg_pipe_inj_arm;
  sf_codeword_t                                   reg_pipe_inj_mask;
  logic         [  NUM_BANKS-1:0]                 pipe_reg_inj_done;

  // SLICE
  logic                                           reg_pipe_llc_alloc_dis;
  llc_count_t   [  NUM_BANKS-1:0][           1:0] pipe_reg_llc_count_s4;
  logic         [  NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err_valid;
  llc_err_event_t [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err;
  logic         [  NUM_BANKS-1:0]                 reg_pipe_llc_inj_arm;
  llc_tag_codeword_t                              reg_pipe_llc_inj_mask;
  logic         [  NUM_BANKS-1:0]                 pipe_reg_llc_inj_done;
  logic         [  NUM_BANKS-1:0]                 reg_llc_inj_arm;
  llc_codeword_t                                  reg_llc_inj_mask;
  logic         [  NUM_BANKS-1:0]                 llc_reg_inj_done;
  logic                                           rcfg_mem_wb_snap;
  logic         [  NUM_BANKS-1:0]                 mem_rcfg_wb_snap_busy;

  // INGRESS TO BANKS
  logic         [  NUM_BANKS-1:0]                 ing_pipe_req_valid;
  ing_req_t     [  NUM_BANKS-1:0]                 ing_pipe_req;
  logic         [  NUM_BANKS-1:0]                 pipe_ing_req_ready;
  logic         [  NUM_BANKS-1:0]                 ing_pipe_rel_valid;
  ing_rel_t     [  NUM_BANKS-1:0]                 ing_pipe_rel;
  logic         [  NUM_BANKS-1:0]                 pipe_ing_rel_ready;
  logic         [  NUM_BANKS-1:0]                 ing_mem_wb_valid;
  wb_beat_t     [  NUM_BANKS-1:0]                 ing_mem_wb;
  logic         [  NUM_BANKS-1:0]                 mem_ing_wb_ready;
  wb_slot_t     [  NUM_BANKS-1:0]                 mem_ing_wb_slot;
  logic         [  NUM_BANKS-1:0]                 ing_snp_srsp_valid;
  ing_srsp_t    [  NUM_BANKS-1:0]                 ing_snp_srsp;
  logic         [  NUM_BANKS-1:0]                 snp_ing_srsp_ready;

  // BYPASS UNIT TO BANKS
  logic         [  NUM_BANKS-1:0]                 byp_ing_piece_valid;
  byp_piece_t   [  NUM_BANKS-1:0]                 byp_ing_piece;
  logic         [  NUM_BANKS-1:0]                 ing_byp_piece_ready;
  logic         [  NUM_BANKS-1:0]                 trk_byp_wr_go_valid;
  byp_go_t      [  NUM_BANKS-1:0]                 trk_byp_wr_go;
  logic         [  NUM_BANKS-1:0]                 byp_mem_wb_valid;
  byp_wb_beat_t [  NUM_BANKS-1:0]                 byp_mem_wb;
  logic         [  NUM_BANKS-1:0]                 mem_byp_wb_ready;
  logic         [  NUM_BANKS-1:0]                 mem_byp_b_valid;
  byp_bresp_t   [  NUM_BANKS-1:0]                 mem_byp_b;
  logic         [  NUM_BANKS-1:0]                 mem_byp_r_valid;
  byp_rbeat_t   [  NUM_BANKS-1:0]                 mem_byp_r;

  // BANKS TO ROUTER
  logic         [  NUM_BANKS-1:0]                 trk_rtr_rsp_valid;
  rtr_rsp_req_t [  NUM_BANKS-1:0]                 trk_rtr_rsp;
  logic         [  NUM_BANKS-1:0]                 rtr_trk_rsp_ready;
  core_vec_t    [  NUM_BANKS-1:0]                 rtr_trk_core_ready;
  logic         [  NUM_BANKS-1:0]                 rtr_trk_done_valid;
  trk_idx_t     [  NUM_BANKS-1:0]                 rtr_trk_done_entry;
  logic         [  NUM_BANKS-1:0]                 rtr_mem_ldb_rd_valid;
  trk_idx_t     [  NUM_BANKS-1:0]                 rtr_mem_ldb_rd_entry;
  line_data_t   [  NUM_BANKS-1:0]                 mem_rtr_ldb_rdata;
  logic         [  NUM_BANKS-1:0][           1:0] pipe_rtr_relcomp_valid;
  rtr_relcomp_t [  NUM_BANKS-1:0][           1:0] pipe_rtr_relcomp;
  core_vec_t                                      rtr_ing_relcomp_space;
  core_vec_t                                      ing_rtr_rel_accept;
  core_vec_t                                      rtr_ing_rel_over;
  logic         [  NUM_BANKS-1:0][ NUM_CORES-1:0] snp_rtr_snp_valid;
  core_snp_t    [  NUM_BANKS-1:0][ NUM_CORES-1:0] snp_rtr_snp;
  logic         [  NUM_BANKS-1:0][ NUM_CORES-1:0] rtr_snp_snp_ready;

  // AXI MASTERS
  logic         [  NUM_BANKS-1:0][   MEM_ID_W-1:0] m_axi_awid;
  logic         [  NUM_BANKS-1:0][ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic         [  NUM_BANKS-1:0][  AXI_LEN_W-1:0] m_axi_awlen;
  logic         [  NUM_BANKS-1:0][ AXI_SIZE_W-1:0] m_axi_awsize;
  logic         [  NUM_BANKS-1:0][AXI_BURST_W-1:0] m_axi_awburst;
  logic         [  NUM_BANKS-1:0]                  m_axi_awvalid;
  logic         [  NUM_BANKS-1:0]                  m_axi_awready;
  logic         [  NUM_BANKS-1:0][ AXI_DATA_W-1:0] m_axi_wdata;
  logic         [  NUM_BANKS-1:0][ AXI_STRB_W-1:0] m_axi_wstrb;
  logic         [  NUM_BANKS-1:0]                  m_axi_wlast;
  logic         [  NUM_BANKS-1:0]                  m_axi_wvalid;
  logic         [  NUM_BANKS-1:0]                  m_axi_wready;
  logic         [  NUM_BANKS-1:0][   MEM_ID_W-1:0] m_axi_bid;
  logic         [  NUM_BANKS-1:0][ AXI_RESP_W-1:0] m_axi_bresp;
  logic         [  NUM_BANKS-1:0]                  m_axi_bvalid;
  logic         [  NUM_BANKS-1:0]                  m_axi_bready;
  logic         [  NUM_BANKS-1:0][   MEM_ID_W-1:0] m_axi_arid;
  logic         [  NUM_BANKS-1:0][ AXI_ADDR_W-1:0] m_axi_araddr;
  logic         [  NUM_BANKS-1:0][  AXI_LEN_W-1:0] m_axi_arlen;
  logic         [  NUM_BANKS-1:0][ AXI_SIZE_W-1:0] m_axi_arsize;
  logic         [  NUM_BANKS-1:0][AXI_BURST_W-1:0] m_axi_arburst;
  logic         [  NUM_BANKS-1:0]                  m_axi_arvalid;
  logic         [  NUM_BANKS-1:0]                  m_axi_arready;
  logic         [  NUM_BANKS-1:0][   MEM_ID_W-1:0] m_axi_rid;
  logic         [  NUM_BANKS-1:0][ AXI_DATA_W-1:0] m_axi_rdata;
  logic         [  NUM_BANKS-1:0][ AXI_RESP_W-1:0] m_axi_rresp;
  logic         [  NUM_BANKS-1:0]                  m_axi_rlast;
  logic         [  NUM_BANKS-1:0]                  m_axi_rvalid;
  logic         [  NUM_BANKS-1:0]                  m_axi_rready;

  // ERROR EVENTS
  logic                                           ing_err_valid;
  err_event_t                                     ing_err;
  logic                                           byp_err_valid;
  err_event_t                                     byp_err;
  logic                                           rcfg_err_valid;
  err_event_t                                     rcfg_err;
  logic         [  NUM_BANKS-1:0][BANK_ERR_SOURCES-1:0] bank_err_valid;
  err_event_t   [  NUM_BANKS-1:0][BANK_ERR_SOURCES-1:0] bank_err;
  logic         [NUM_ERR_SOURCES-1:0]             src_reg_err_valid;
  err_event_t   [NUM_ERR_SOURCES-1:0]             src_reg_err;

  rwz_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // REGISTERS
  rwz_regs #(
      .NUM_ERR_SOURCES(NUM_ERR_SOURCES)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_pprot           (apb_pprot),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
      .node_irq            (node_irq),
      .reg_dec_shadow_dmask(reg_dec_shadow_dmask),
      .reg_dec_shadow_win  (reg_dec_shadow_win),
      .reg_dec_strict      (reg_dec_strict),
      .dec_reg_active_dmask(dec_reg_active_dmask),
      .dec_active_win      (dec_active_win),
      .reg_rcfg_cmd_valid  (reg_rcfg_cmd_valid),
      .reg_rcfg_cmd        (reg_rcfg_cmd),
      .rcfg_reg_busy       (rcfg_reg_busy),
      .rcfg_reg_op         (rcfg_reg_op),
      .rcfg_reg_epoch      (rcfg_reg_epoch),
      .rcfg_reg_done       (rcfg_reg_done),
      .swp_reg_init_busy   (!swp_init_done),
      .src_reg_err_valid   (src_reg_err_valid),
      .src_reg_err         (src_reg_err),
      .reg_pipe_inj_arm    (reg_pipe_inj_arm),
      .reg_pipe_inj_mask   (reg_pipe_inj_mask),
      .pipe_reg_inj_done   (pipe_reg_inj_done),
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

  // ERROR SOURCES
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned src = 0; src < BANK_ERR_SOURCES; src++) begin
        src_reg_err_valid[bank*BANK_ERR_SOURCES+src] = bank_err_valid[bank][src];
        src_reg_err[bank*BANK_ERR_SOURCES+src] = bank_err[bank][src];
      end
    end
    src_reg_err_valid[ERR_ING]  = ing_err_valid;
    src_reg_err[ERR_ING]        = ing_err;
    src_reg_err_valid[ERR_BYP]  = byp_err_valid;
    src_reg_err[ERR_BYP]        = byp_err;
    src_reg_err_valid[ERR_RCFG] = rcfg_err_valid;
    src_reg_err[ERR_RCFG]       = rcfg_err;
  end

  // DECODE AND POLICY
  rwz_decode u_decode (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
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

  // RECONFIGURATION
  rwz_rcfg u_rcfg (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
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
      .rcfg_err_valid         (rcfg_err_valid),
      .rcfg_err               (rcfg_err),
      .rcfg_mem_wb_snap       (rcfg_mem_wb_snap),
      .mem_rcfg_wb_snap_busy  (mem_rcfg_wb_snap_busy)
  );

  rwz_sweep u_sweep (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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

  // INGRESS
  rwz_ingress u_ingress (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .swp_ing_init_done    (swp_init_done),
      .core_node_req_valid  (core_node_req_valid),
      .node_core_req_ready  (node_core_req_ready),
      .core_node_req        (core_node_req),
      .core_node_rel_valid  (core_node_rel_valid),
      .node_core_rel_ready  (node_core_rel_ready),
      .core_node_rel        (core_node_rel),
      .core_node_srsp_valid (core_node_srsp_valid),
      .node_core_srsp_ready (node_core_srsp_ready),
      .core_node_srsp       (core_node_srsp),
      .ing_pipe_req_valid   (ing_pipe_req_valid),
      .ing_pipe_req         (ing_pipe_req),
      .pipe_ing_req_ready   (pipe_ing_req_ready),
      .ing_pipe_rel_valid   (ing_pipe_rel_valid),
      .ing_pipe_rel         (ing_pipe_rel),
      .pipe_ing_rel_ready   (pipe_ing_rel_ready),
      .ing_mem_wb_valid     (ing_mem_wb_valid),
      .ing_mem_wb           (ing_mem_wb),
      .mem_ing_wb_ready     (mem_ing_wb_ready),
      .mem_ing_wb_slot      (mem_ing_wb_slot),
      .ing_snp_srsp_valid   (ing_snp_srsp_valid),
      .ing_snp_srsp         (ing_snp_srsp),
      .snp_ing_srsp_ready   (snp_ing_srsp_ready),
      .rcfg_ing_req_close   (rcfg_ing_req_close),
      .rcfg_ing_drain_prio  (rcfg_ing_drain_prio),
      .rcfg_ing_hold        (rcfg_ing_hold),
      .ing_rcfg_queued_cores(ing_rcfg_queued_cores),
      .byp_ing_piece_valid  (byp_ing_piece_valid),
      .byp_ing_piece        (byp_ing_piece),
      .ing_byp_piece_ready  (ing_byp_piece_ready),
      .rtr_ing_relcomp_space(rtr_ing_relcomp_space),
      .ing_rtr_rel_accept   (ing_rtr_rel_accept),
      .rtr_ing_rel_over     (rtr_ing_rel_over),
      .ing_err_valid        (ing_err_valid),
      .ing_err              (ing_err)
  );

  // BYPASS
  rwz_byp u_byp (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .swp_byp_init_done  (swp_init_done),
      .byp_awid           (byp_awid),
      .byp_awaddr         (byp_awaddr),
      .byp_awlen          (byp_awlen),
      .byp_awsize         (byp_awsize),
      .byp_awburst        (byp_awburst),
      .byp_awvalid        (byp_awvalid),
      .byp_awready        (byp_awready),
      .byp_wdata          (byp_wdata),
      .byp_wstrb          (byp_wstrb),
      .byp_wlast          (byp_wlast),
      .byp_wvalid         (byp_wvalid),
      .byp_wready         (byp_wready),
      .byp_bid            (byp_bid),
      .byp_bresp          (byp_bresp),
      .byp_bvalid         (byp_bvalid),
      .byp_bready         (byp_bready),
      .byp_arid           (byp_arid),
      .byp_araddr         (byp_araddr),
      .byp_arlen          (byp_arlen),
      .byp_arsize         (byp_arsize),
      .byp_arburst        (byp_arburst),
      .byp_arvalid        (byp_arvalid),
      .byp_arready        (byp_arready),
      .byp_rid            (byp_rid),
      .byp_rdata          (byp_rdata),
      .byp_rresp          (byp_rresp),
      .byp_rlast          (byp_rlast),
      .byp_rvalid         (byp_rvalid),
      .byp_rready         (byp_rready),
      .dec_byp_win        (dec_active_win),
      .rcfg_byp_hold      (rcfg_byp_hold),
      .byp_rcfg_win_busy  (byp_rcfg_win_busy),
      .byp_ing_piece_valid(byp_ing_piece_valid),
      .byp_ing_piece      (byp_ing_piece),
      .ing_byp_piece_ready(ing_byp_piece_ready),
      .trk_byp_wr_go_valid(trk_byp_wr_go_valid),
      .trk_byp_wr_go      (trk_byp_wr_go),
      .byp_mem_wb_valid   (byp_mem_wb_valid),
      .byp_mem_wb         (byp_mem_wb),
      .mem_byp_wb_ready   (mem_byp_wb_ready),
      .mem_byp_b_valid    (mem_byp_b_valid),
      .mem_byp_b          (mem_byp_b),
      .mem_byp_r_valid    (mem_byp_r_valid),
      .mem_byp_r          (mem_byp_r),
      .byp_err_valid      (byp_err_valid),
      .byp_err            (byp_err)
  );

  // BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    rwz_bank #(
        .BANK(BANK_W'(bank))
    ) u_bank (
        .clk                      (clk),
        .rst_n                    (rst_sync_n),
        .ing_pipe_req_valid       (ing_pipe_req_valid[bank]),
        .ing_pipe_req             (ing_pipe_req[bank]),
        .pipe_ing_req_ready       (pipe_ing_req_ready[bank]),
        .ing_pipe_rel_valid       (ing_pipe_rel_valid[bank]),
        .ing_pipe_rel             (ing_pipe_rel[bank]),
        .pipe_ing_rel_ready       (pipe_ing_rel_ready[bank]),
        .ing_mem_wb_valid         (ing_mem_wb_valid[bank]),
        .ing_mem_wb               (ing_mem_wb[bank]),
        .mem_ing_wb_ready         (mem_ing_wb_ready[bank]),
        .mem_ing_wb_slot          (mem_ing_wb_slot[bank]),
        .ing_snp_srsp_valid       (ing_snp_srsp_valid[bank]),
        .ing_snp_srsp             (ing_snp_srsp[bank]),
        .snp_ing_srsp_ready       (snp_ing_srsp_ready[bank]),
        .dec_pipe_core_dmask      (dec_pipe_core_dmask),
        .dec_pipe_strict          (dec_pipe_strict),
        .swp_pipe_init_valid      (swp_pipe_init_valid),
        .swp_pipe_init_row        (swp_pipe_init_row),
        .swp_pipe_pass_valid      (swp_pipe_pass_valid[bank]),
        .swp_pipe_pass_row        (swp_pipe_pass_row[bank]),
        .swp_pipe_pass_force      (swp_pipe_pass_force[bank]),
        .pipe_swp_pass_ready      (pipe_swp_pass_ready[bank]),
        .swp_pipe_scope           (swp_pipe_scope),
        .pipe_swp_done_valid_s4   (pipe_swp_done_valid_s4[bank]),
        .pipe_swp_done_s4         (pipe_swp_done_s4[bank]),
        .swp_trk_sweep_active     (swp_trk_sweep_active),
        .trk_swp_bi_free          (trk_swp_bi_free[bank]),
        .rcfg_trk_range           (rcfg_trk_range),
        .trk_rcfg_range_busy      (trk_rcfg_range_busy[bank]),
        .trk_rcfg_req_cores       (trk_rcfg_req_cores[bank]),
        .trk_rcfg_snp_cores       (trk_rcfg_snp_cores[bank]),
        .reg_pipe_inj_arm         (reg_pipe_inj_arm[bank]),
        .reg_pipe_inj_mask        (reg_pipe_inj_mask),
        .pipe_reg_inj_done        (pipe_reg_inj_done[bank]),
        .reg_pipe_llc_inj_arm     (reg_pipe_llc_inj_arm[bank]),
        .reg_pipe_llc_inj_mask    (reg_pipe_llc_inj_mask),
        .pipe_reg_llc_inj_done    (pipe_reg_llc_inj_done[bank]),
        .reg_llc_inj_arm          (reg_llc_inj_arm[bank]),
        .reg_llc_inj_mask         (reg_llc_inj_mask),
        .llc_reg_inj_done         (llc_reg_inj_done[bank]),
        .reg_pipe_llc_alloc_dis   (reg_pipe_llc_alloc_dis),
        .pipe_reg_llc_count_s4    (pipe_reg_llc_count_s4[bank]),
        .rcfg_mem_wb_snap         (rcfg_mem_wb_snap),
        .mem_rcfg_wb_snap_busy    (mem_rcfg_wb_snap_busy[bank]),
        .bank_llc_err_valid       (bank_llc_err_valid[bank]),
        .bank_llc_err             (bank_llc_err[bank]),
        .trk_byp_wr_go_valid      (trk_byp_wr_go_valid[bank]),
        .trk_byp_wr_go            (trk_byp_wr_go[bank]),
        .byp_mem_wb_valid         (byp_mem_wb_valid[bank]),
        .byp_mem_wb               (byp_mem_wb[bank]),
        .mem_byp_wb_ready         (mem_byp_wb_ready[bank]),
        .mem_byp_b_valid          (mem_byp_b_valid[bank]),
        .mem_byp_b                (mem_byp_b[bank]),
        .mem_byp_r_valid          (mem_byp_r_valid[bank]),
        .mem_byp_r                (mem_byp_r[bank]),
        .trk_rtr_rsp_valid        (trk_rtr_rsp_valid[bank]),
        .trk_rtr_rsp              (trk_rtr_rsp[bank]),
        .rtr_trk_rsp_ready        (rtr_trk_rsp_ready[bank]),
        .rtr_trk_core_ready       (rtr_trk_core_ready[bank]),
        .rtr_trk_done_valid       (rtr_trk_done_valid[bank]),
        .rtr_trk_done_entry       (rtr_trk_done_entry[bank]),
        .rtr_mem_ldb_rd_valid     (rtr_mem_ldb_rd_valid[bank]),
        .rtr_mem_ldb_rd_entry     (rtr_mem_ldb_rd_entry[bank]),
        .mem_rtr_ldb_rdata        (mem_rtr_ldb_rdata[bank]),
        .pipe_rtr_relcomp_valid_s4(pipe_rtr_relcomp_valid[bank]),
        .pipe_rtr_relcomp_s4      (pipe_rtr_relcomp[bank]),
        .snp_rtr_snp_valid        (snp_rtr_snp_valid[bank]),
        .snp_rtr_snp              (snp_rtr_snp[bank]),
        .rtr_snp_snp_ready        (rtr_snp_snp_ready[bank]),
        .m_axi_awid               (m_axi_awid[bank]),
        .m_axi_awaddr             (m_axi_awaddr[bank]),
        .m_axi_awlen              (m_axi_awlen[bank]),
        .m_axi_awsize             (m_axi_awsize[bank]),
        .m_axi_awburst            (m_axi_awburst[bank]),
        .m_axi_awvalid            (m_axi_awvalid[bank]),
        .m_axi_awready            (m_axi_awready[bank]),
        .m_axi_wdata              (m_axi_wdata[bank]),
        .m_axi_wstrb              (m_axi_wstrb[bank]),
        .m_axi_wlast              (m_axi_wlast[bank]),
        .m_axi_wvalid             (m_axi_wvalid[bank]),
        .m_axi_wready             (m_axi_wready[bank]),
        .m_axi_bid                (m_axi_bid[bank]),
        .m_axi_bresp              (m_axi_bresp[bank]),
        .m_axi_bvalid             (m_axi_bvalid[bank]),
        .m_axi_bready             (m_axi_bready[bank]),
        .m_axi_arid               (m_axi_arid[bank]),
        .m_axi_araddr             (m_axi_araddr[bank]),
        .m_axi_arlen              (m_axi_arlen[bank]),
        .m_axi_arsize             (m_axi_arsize[bank]),
        .m_axi_arburst            (m_axi_arburst[bank]),
        .m_axi_arvalid            (m_axi_arvalid[bank]),
        .m_axi_arready            (m_axi_arready[bank]),
        .m_axi_rid                (m_axi_rid[bank]),
        .m_axi_rdata              (m_axi_rdata[bank]),
        .m_axi_rresp              (m_axi_rresp[bank]),
        .m_axi_rlast              (m_axi_rlast[bank]),
        .m_axi_rvalid             (m_axi_rvalid[bank]),
        .m_axi_rready             (m_axi_rready[bank]),
        .bank_err_valid           (bank_err_valid[bank]),
        .bank_err                 (bank_err[bank])
    );
  end

  rwz_rsp_router u_rsp_router (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .trk_rtr_rsp_valid     (trk_rtr_rsp_valid),
      .trk_rtr_rsp           (trk_rtr_rsp),
      .rtr_trk_rsp_ready     (rtr_trk_rsp_ready),
      .rtr_trk_core_ready    (rtr_trk_core_ready),
      .rtr_trk_done_valid    (rtr_trk_done_valid),
      .rtr_trk_done_entry    (rtr_trk_done_entry),
      .rtr_mem_ldb_rd_valid  (rtr_mem_ldb_rd_valid),
      .rtr_mem_ldb_rd_entry  (rtr_mem_ldb_rd_entry),
      .mem_rtr_ldb_rdata     (mem_rtr_ldb_rdata),
      .pipe_rtr_relcomp_valid(pipe_rtr_relcomp_valid),
      .pipe_rtr_relcomp      (pipe_rtr_relcomp),
      .rtr_ing_relcomp_space (rtr_ing_relcomp_space),
      .ing_rtr_rel_accept    (ing_rtr_rel_accept),
      .rtr_ing_rel_over      (rtr_ing_rel_over),
      .snp_rtr_snp_valid     (snp_rtr_snp_valid),
      .snp_rtr_snp           (snp_rtr_snp),
      .rtr_snp_snp_ready     (rtr_snp_snp_ready),
      .node_core_rsp_valid   (node_core_rsp_valid),
      .core_node_rsp_ready   (core_node_rsp_ready),
      .node_core_rsp         (node_core_rsp),
      .node_core_snp_valid   (node_core_snp_valid),
      .core_node_snp_ready   (core_node_snp_ready),
      .node_core_snp         (node_core_snp)
  );

  // MEMORY PORTS
  assign mem0_awid = m_axi_awid[0];
  assign mem0_awaddr = m_axi_awaddr[0];
  assign mem0_awlen = m_axi_awlen[0];
  assign mem0_awsize = m_axi_awsize[0];
  assign mem0_awburst = m_axi_awburst[0];
  assign mem0_awvalid = m_axi_awvalid[0];
  assign m_axi_awready[0] = mem0_awready;
  assign mem0_wdata = m_axi_wdata[0];
  assign mem0_wstrb = m_axi_wstrb[0];
  assign mem0_wlast = m_axi_wlast[0];
  assign mem0_wvalid = m_axi_wvalid[0];
  assign m_axi_wready[0] = mem0_wready;
  assign m_axi_bid[0] = mem0_bid;
  assign m_axi_bresp[0] = mem0_bresp;
  assign m_axi_bvalid[0] = mem0_bvalid;
  assign mem0_bready = m_axi_bready[0];
  assign mem0_arid = m_axi_arid[0];
  assign mem0_araddr = m_axi_araddr[0];
  assign mem0_arlen = m_axi_arlen[0];
  assign mem0_arsize = m_axi_arsize[0];
  assign mem0_arburst = m_axi_arburst[0];
  assign mem0_arvalid = m_axi_arvalid[0];
  assign m_axi_arready[0] = mem0_arready;
  assign m_axi_rid[0] = mem0_rid;
  assign m_axi_rdata[0] = mem0_rdata;
  assign m_axi_rresp[0] = mem0_rresp;
  assign m_axi_rlast[0] = mem0_rlast;
  assign m_axi_rvalid[0] = mem0_rvalid;
  assign mem0_rready = m_axi_rready[0];

  assign mem1_awid = m_axi_awid[1];
  assign mem1_awaddr = m_axi_awaddr[1];
  assign mem1_awlen = m_axi_awlen[1];
  assign mem1_awsize = m_axi_awsize[1];
  assign mem1_awburst = m_axi_awburst[1];
  assign mem1_awvalid = m_axi_awvalid[1];
  assign m_axi_awready[1] = mem1_awready;
  assign mem1_wdata = m_axi_wdata[1];
  assign mem1_wstrb = m_axi_wstrb[1];
  assign mem1_wlast = m_axi_wlast[1];
  assign mem1_wvalid = m_axi_wvalid[1];
  assign m_axi_wready[1] = mem1_wready;
  assign m_axi_bid[1] = mem1_bid;
  assign m_axi_bresp[1] = mem1_bresp;
  assign m_axi_bvalid[1] = mem1_bvalid;
  assign mem1_bready = m_axi_bready[1];
  assign mem1_arid = m_axi_arid[1];
  assign mem1_araddr = m_axi_araddr[1];
  assign mem1_arlen = m_axi_arlen[1];
  assign mem1_arsize = m_axi_arsize[1];
  assign mem1_arburst = m_axi_arburst[1];
  assign mem1_arvalid = m_axi_arvalid[1];
  assign m_axi_arready[1] = mem1_arready;
  assign m_axi_rid[1] = mem1_rid;
  assign m_axi_rdata[1] = mem1_rdata;
  assign m_axi_rresp[1] = mem1_rresp;
  assign m_axi_rlast[1] = mem1_rlast;
  assign m_axi_rvalid[1] = mem1_rvalid;
  assign mem1_rready = m_axi_rready[1];

endmodule
