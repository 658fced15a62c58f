// Memory master of one bank: read queue, AXI IDs, line-data buffer and writeback buffer.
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
    input  logic     snp_mem_wb_valid,
    input  wb_beat_t snp_mem_wb,
    output logic     mem_snp_wb_ready,

    // LINE-DATA BUFFER
    input  logic    snp_mem_ldb_valid,
    input  ldb_wr_t snp_mem_ldb,
    input  logic    rtr_mem_ldb_rd_valid,
    input  ldb_rd_t rtr_mem_ldb_rd,
    output beat_t   mem_rtr_ldb_rdata,     // the cycle after the read

    // AXI4 MASTER
    output logic [  MEM_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  MEM_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  MEM_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  MEM_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // STATUS AND ERRORS
    output logic       mem_idle,
    output logic       mem_err_valid,
    output err_event_t mem_err
);

endmodule
