// Line-data buffer of one bank: R beats and snoop data into the tracker slots, router reads out.
module rwz_mem_line_buf
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,   // out of reset for a clock edge

    // AXI4 READ DATA
    input  logic [  MEM_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // SLOT ACCESS
    input  logic    snp_mem_ldb_valid,
    input  ldb_wr_t snp_mem_ldb,
    input  logic    rtr_mem_ldb_rd_valid,
    input  ldb_rd_t rtr_mem_ldb_rd,
    output beat_t   mem_rtr_ldb_rdata,

    // COMPLETION
    output logic         rd_done_valid,
    output mem_rd_done_t rd_done,
    output logic         r_idle
);

  localparam int unsigned SLOT_BEATS = TRK_ENTRIES * BEATS_PER_LINE;
  localparam int unsigned RAM_DEPTH_MIN = 128;
  // Small builds keep the full macro depth, because the RAM wrapper tiles in whole macro rows.
  localparam int unsigned RAM_DEPTH = (SLOT_BEATS < RAM_DEPTH_MIN) ? RAM_DEPTH_MIN : SLOT_BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned R_DEPTH = 2;

  typedef struct packed {
    trk_idx_t entry;
    logic     last;
    logic     bad;
    beat_t    data;
  } r_entry_t;

  r_entry_t                  r_push_data;
  r_entry_t                  r_head;
  logic                      r_push_ready;
  logic                      r_pop_valid;
  logic                      r_pop;
  trk_vec_t                  err_q;  // an earlier beat of the entry's read failed
  logic                      done_valid_q;
  trk_idx_t                  done_entry_q;
  logic                      done_err_q;
  logic                      ram_wr_en;
  logic     [RAM_ADDR_W-1:0] ram_wr_addr;
  beat_t                     ram_wr_data;

  // R INPUT
  // Beats are staged so that rready comes from flops and a snoop write can take the RAM port.
  assign r_push_data = '{
          entry: m_axi_rid[TRK_W-1:0],
          last: m_axi_rlast,
          bad: (m_axi_rresp != AXI_RESP_OKAY),
          data: m_axi_rdata
      };

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid && live),
      .push_ready(r_push_ready),
      .push_data (r_push_data),
      .pop_valid (r_pop_valid),
      .pop_ready (r_pop),
      .pop_data  (r_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_rready = live && r_push_ready;

  if (MEM_ID_W > TRK_W) begin : g_rid_high
    logic unused_rid_high;
    assign unused_rid_high = ^m_axi_rid[MEM_ID_W-1:TRK_W];
  end

  // SLOT WRITE
  assign r_pop = r_pop_valid && !snp_mem_ldb_valid;
  assign ram_wr_en = snp_mem_ldb_valid || r_pop_valid;
  assign ram_wr_addr = snp_mem_ldb_valid ? RAM_ADDR_W'({snp_mem_ldb.entry, snp_mem_ldb.beat})
                                         : RAM_ADDR_W'({r_head.entry, r_head.last});
  assign ram_wr_data = snp_mem_ldb_valid ? snp_mem_ldb.data : r_head.data;

  rwz_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rtr_mem_ldb_rd_valid),
      .rd_addr(RAM_ADDR_W'({rtr_mem_ldb_rd.entry, rtr_mem_ldb_rd.beat})),
      .rd_data(mem_rtr_ldb_rdata),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask('1)
  );

  // READ COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      if (r_pop && !r_head.last) begin
        err_q[r_head.entry] <= r_head.bad;
      end
      done_valid_q <= r_pop && r_head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (r_pop && r_head.last) begin
      done_entry_q <= r_head.entry;
      done_err_q   <= err_q[r_head.entry] || r_head.bad;
    end
  end

  assign rd_done_valid = done_valid_q;
  assign rd_done = '{entry: done_entry_q, err: done_err_q};
  assign r_idle = !r_pop_valid && !done_valid_q;

endmodule
