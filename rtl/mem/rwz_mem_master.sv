// Memory master of one bank.
module rwz_mem_master
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // READS
    input  logic         pipe_mem_rd_valid_s3,
    input  mem_rd_req_t  pipe_mem_rd_s3,
    input  logic         trk_mem_rd_valid,
    input  mem_rd_req_t  trk_mem_rd,
    output logic         mem_trk_rd_ready,
    output logic         mem_trk_rd_done_valid,
    output mem_rd_done_t mem_trk_rd_done,

    // WRITEBACK BUFFER
    input  logic     ing_mem_wb_valid,
    input  wb_beat_t ing_mem_wb,
    output logic     mem_ing_wb_ready,
    output wb_slot_t mem_ing_wb_slot,   // slot of a beat 0 taken in this cycle
    input  logic     snp_mem_wb_valid,
    input  wb_beat_t snp_mem_wb,
    output logic     mem_snp_wb_ready,

    // BYPASS PIECES
    input  logic         byp_mem_wb_valid,
    input  byp_wb_beat_t byp_mem_wb,
    output logic         mem_byp_wb_ready,
    output logic         mem_trk_byp_wr_done_valid,
    output trk_idx_t     mem_trk_byp_wr_done_entry,
    output logic         mem_byp_b_valid,
    output byp_bresp_t   mem_byp_b,
    output logic         mem_byp_r_valid,
    output byp_rbeat_t   mem_byp_r,

    // SLICE SLOTS
    output logic     [1:0] mem_pipe_wb_free,
    output wb_slot_t [1:0] mem_pipe_wb_slot,
    input  logic     [1:0] pipe_mem_wb_may_take_s3,
    input  logic     [1:0] pipe_mem_wb_take_valid_s3,
    input  wb_take_t [1:0] pipe_mem_wb_take_s3,
    input  logic     [1:0] pipe_mem_wb_join_valid_s3,
    input  wb_join_t [1:0] pipe_mem_wb_join_s3,
    output logic     [1:0] mem_trk_wb_kept_valid,      // snoop data, then bypass data
    output wb_kept_t [1:0] mem_trk_wb_kept,

    // DATA UNIT
    output logic mem_llc_r_valid,
    output llc_r_beat_t mem_llc_r,
    input logic llc_mem_r_ready,
    input logic llc_mem_ldb_valid,
    input llc_ldb_wr_t llc_mem_ldb,
    output logic mem_llc_ldb_ready,
    input logic llc_mem_wb_rd_valid,
    input wb_slot_t llc_mem_wb_rd_slot,
    output logic mem_llc_wb_rd_ready,
    output beat_t [BEATS_PER_LINE-1:0] mem_llc_wb_rd_data,  // LLC_WB_RD_LATENCY after the read
    output line_strb_t mem_llc_wb_rd_strb,
    input logic llc_mem_wb_wr_valid,
    input llc_wb_wr_t llc_mem_wb_wr,
    output logic mem_llc_wb_wr_ready,
    input logic [SUBARRAYS-1:0] llc_mem_rd_done_valid,
    input llc_data_done_t [SUBARRAYS-1:0] llc_mem_rd_done,
    input logic [SUBARRAYS-1:0] llc_mem_wr_done_valid,
    input llc_data_done_t [SUBARRAYS-1:0] llc_mem_wr_done,

    // CMD_DONE SNAPSHOT
    input  logic rcfg_mem_wb_snap,
    output logic mem_rcfg_wb_snap_busy,

    // LINE-DATA BUFFER
    input  logic       snp_mem_ldb_valid,
    input  ldb_wr_t    snp_mem_ldb,
    input  logic       rtr_mem_ldb_rd_valid,
    input  trk_idx_t   rtr_mem_ldb_rd_entry,
    output line_data_t mem_rtr_ldb_rdata,     // the cycle after the read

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
    output logic       [MEM_ERR_SOURCES-1:0] mem_err_valid,
    output err_event_t [MEM_ERR_SOURCES-1:0] mem_err
);

  // OUT OF RESET
  logic live_q;

  localparam int unsigned DEP_PORTS = 3;

  // READ QUEUE TO WRITEBACK BUFFER
  logic                         rd_valid_s3;
  line_addr_t                   s3_check_line;
  logic                         s3_check_hit;
  wb_slot_t                     s3_check_slot;
  line_addr_t                   trk_check_line;
  logic                         trk_check_hit;
  wb_slot_t                     trk_check_slot;
  logic                         wb_free_valid;
  wb_slot_t                     wb_free_slot;
  line_addr_t   [DEP_PORTS-1:0] wb_dep_line;
  logic         [DEP_PORTS-1:0] wb_dep_rd_hit;
  trk_idx_t     [DEP_PORTS-1:0] wb_dep_rd_entry;
  logic                         rd_arrive_valid;
  mem_rd_req_t                  rd_arrive;

  // COMPLETION AND ERRORS
  logic                         rd_done_valid;
  mem_rd_done_t                 rd_done;
  logic                         rd_done_mem;
  line_addr_t                   rd_done_line;
  logic                         wb_err_valid;
  line_addr_t                   wb_err_line;
  logic                         rd_err_valid_q;
  line_addr_t                   rd_err_line_q;

  // No ready is raised before the first clock edge after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // READS
  // A bypass read that hit in the slice makes no AR, and its line comes from the data unit.
  assign rd_valid_s3 = pipe_mem_rd_valid_s3 && !pipe_mem_rd_s3.llc_hit;

  rwz_mem_rd_queue #(
      .DEP_PORTS(DEP_PORTS)
  ) u_rd_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .live                (live_q),
      .pipe_mem_rd_valid_s3(rd_valid_s3),
      .pipe_mem_rd_s3      (pipe_mem_rd_s3),
      .trk_mem_rd_valid    (trk_mem_rd_valid),
      .trk_mem_rd          (trk_mem_rd),
      .mem_trk_rd_ready    (mem_trk_rd_ready),
      .s3_check_line       (s3_check_line),
      .s3_check_hit        (s3_check_hit),
      .s3_check_slot       (s3_check_slot),
      .trk_check_line      (trk_check_line),
      .trk_check_hit       (trk_check_hit),
      .trk_check_slot      (trk_check_slot),
      .wb_free_valid       (wb_free_valid),
      .wb_free_slot        (wb_free_slot),
      .rd_done_valid       (rd_done_valid),
      .rd_done_entry       (rd_done.entry),
      .rd_done_line        (rd_done_line),
      .wb_dep_line         (wb_dep_line),
      .wb_dep_rd_hit       (wb_dep_rd_hit),
      .wb_dep_rd_entry     (wb_dep_rd_entry),
      .rd_arrive_valid     (rd_arrive_valid),
      .rd_arrive           (rd_arrive),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready)
  );

  rwz_mem_line_buf u_line_buf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .live                (live_q),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .mem_llc_r_valid     (mem_llc_r_valid),
      .mem_llc_r           (mem_llc_r),
      .llc_mem_r_ready     (llc_mem_r_ready),
      .llc_mem_ldb_valid   (llc_mem_ldb_valid),
      .llc_mem_ldb         (llc_mem_ldb),
      .mem_llc_ldb_ready   (mem_llc_ldb_ready),
      .snp_mem_ldb_valid   (snp_mem_ldb_valid),
      .snp_mem_ldb         (snp_mem_ldb),
      .rtr_mem_ldb_rd_valid(rtr_mem_ldb_rd_valid),
      .rtr_mem_ldb_rd_entry(rtr_mem_ldb_rd_entry),
      .mem_rtr_ldb_rdata   (mem_rtr_ldb_rdata),
      .rd_arrive_valid     (rd_arrive_valid),
      .rd_arrive           (rd_arrive),
      .hit_arrive_valid    (pipe_mem_rd_valid_s3 && pipe_mem_rd_s3.llc_hit),
      .hit_arrive          (pipe_mem_rd_s3),
      .mem_byp_r_valid     (mem_byp_r_valid),
      .mem_byp_r           (mem_byp_r),
      .rd_done_valid       (rd_done_valid),
      .rd_done             (rd_done),
      .rd_done_mem         (rd_done_mem)
  );

  assign mem_trk_rd_done_valid = rd_done_valid;
  assign mem_trk_rd_done = rd_done;

  // WRITES
  rwz_mem_wb_buf u_wb_buf (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .live                     (live_q),
      .ing_mem_wb_valid         (ing_mem_wb_valid),
      .ing_mem_wb               (ing_mem_wb),
      .mem_ing_wb_ready         (mem_ing_wb_ready),
      .mem_ing_wb_slot          (mem_ing_wb_slot),
      .snp_mem_wb_valid         (snp_mem_wb_valid),
      .snp_mem_wb               (snp_mem_wb),
      .mem_snp_wb_ready         (mem_snp_wb_ready),
      .byp_mem_wb_valid         (byp_mem_wb_valid),
      .byp_mem_wb               (byp_mem_wb),
      .mem_byp_wb_ready         (mem_byp_wb_ready),
      .mem_pipe_wb_free         (mem_pipe_wb_free),
      .mem_pipe_wb_slot         (mem_pipe_wb_slot),
      .pipe_mem_wb_may_take_s3  (pipe_mem_wb_may_take_s3),
      .pipe_mem_wb_take_valid_s3(pipe_mem_wb_take_valid_s3),
      .pipe_mem_wb_take_s3      (pipe_mem_wb_take_s3),
      .pipe_mem_wb_join_valid_s3(pipe_mem_wb_join_valid_s3),
      .pipe_mem_wb_join_s3      (pipe_mem_wb_join_s3),
      .mem_trk_wb_kept_valid    (mem_trk_wb_kept_valid),
      .mem_trk_wb_kept          (mem_trk_wb_kept),
      .llc_mem_wb_rd_valid      (llc_mem_wb_rd_valid),
      .llc_mem_wb_rd_slot       (llc_mem_wb_rd_slot),
      .mem_llc_wb_rd_ready      (mem_llc_wb_rd_ready),
      .mem_llc_wb_rd_data       (mem_llc_wb_rd_data),
      .mem_llc_wb_rd_strb       (mem_llc_wb_rd_strb),
      .llc_mem_wb_wr_valid      (llc_mem_wb_wr_valid),
      .llc_mem_wb_wr            (llc_mem_wb_wr),
      .mem_llc_wb_wr_ready      (mem_llc_wb_wr_ready),
      .llc_mem_rd_done_valid    (llc_mem_rd_done_valid),
      .llc_mem_rd_done          (llc_mem_rd_done),
      .llc_mem_wr_done_valid    (llc_mem_wr_done_valid),
      .llc_mem_wr_done          (llc_mem_wr_done),
      .mem_trk_byp_wr_done_valid(mem_trk_byp_wr_done_valid),
      .mem_trk_byp_wr_done_entry(mem_trk_byp_wr_done_entry),
      .mem_byp_b_valid          (mem_byp_b_valid),
      .mem_byp_b                (mem_byp_b),
      .s3_check_line            (s3_check_line),
      .s3_check_hit             (s3_check_hit),
      .s3_check_slot            (s3_check_slot),
      .trk_check_line           (trk_check_line),
      .trk_check_hit            (trk_check_hit),
      .trk_check_slot           (trk_check_slot),
      .wb_free_valid            (wb_free_valid),
      .wb_free_slot             (wb_free_slot),
      .wb_dep_line              (wb_dep_line),
      .wb_dep_rd_hit            (wb_dep_rd_hit),
      .wb_dep_rd_entry          (wb_dep_rd_entry),
      .rd_done_valid            (rd_done_valid),
      .rd_done_entry            (rd_done.entry),
      .rcfg_mem_wb_snap         (rcfg_mem_wb_snap),
      .mem_rcfg_wb_snap_busy    (mem_rcfg_wb_snap_busy),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .wb_err_valid             (wb_err_valid),
      .wb_err_line              (wb_err_line)
  );

  // ERROR EVENTS
  // A slice line with an error was logged by the data unit, so only R errors are logged here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_valid_q <= 1'b0;
    end else begin
      rd_err_valid_q <= rd_done_valid && rd_done_mem && rd_done.err;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_done_valid && rd_done_mem && rd_done.err) begin
      rd_err_line_q <= rd_done_line;
    end
  end

  assign mem_err_valid = {wb_err_valid, rd_err_valid_q};
  assign mem_err[0] = '{
          cls: ERR_MEM_READ,
          count: ERR_COUNT_W'(1),
          bank: BANK,
          line: rd_err_line_q,
          core: '0,
          way: '0,
          syndrome: '0
      };
  assign mem_err[1] = '{
          cls: ERR_MEM_WRITE,
          count: ERR_COUNT_W'(1),
          bank: BANK,
          line: wb_err_line,
          core: '0,
          way: '0,
          syndrome: '0
      };

endmodule
