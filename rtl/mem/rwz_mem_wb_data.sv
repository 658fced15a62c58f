// Beat RAMs of one bank's writeback buffer and its AXI W channel.
module rwz_mem_wb_data
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WRITES
    input logic                          beat_wr_valid,  // staged writer beat
    input logic                          beat_wr_index,
    input wb_slot_t                      beat_wr_slot,
    input logic     [    AXI_STRB_W-1:0] beat_wr_strb,
    input beat_t                         beat_wr_data,
    input logic                          line_wr_valid,  // victim line, all strobes
    input wb_slot_t                      line_wr_slot,
    input beat_t    [BEATS_PER_LINE-1:0] line_wr_data,

    // DATA UNIT READ
    output logic w_first,  // W was refused last cycle and goes first
    input logic line_rd_valid,
    input wb_slot_t line_rd_slot,
    output beat_t [BEATS_PER_LINE-1:0] line_rd_data,  // the cycle after the read
    output line_strb_t line_rd_strb,

    // AW ISSUE
    input  logic     issue,
    input  wb_slot_t issue_slot,
    output logic     issue_ready,

    // AXI4 WRITE DATA
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready
);

  localparam int unsigned RAM_W = AXI_STRB_W + BEAT_W;
  localparam int unsigned W_SLOT_DEPTH = 4;
  localparam int unsigned W_DATA_DEPTH = 4;
  localparam int unsigned W_DATA_CNT_W = $clog2(W_DATA_DEPTH + 1);

  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef struct packed {
    logic  last;
    strb_t strb;
    beat_t data;
  } w_entry_t;

  logic [BEATS_PER_LINE-1:0] ram_wr_en;
  wb_slot_t [BEATS_PER_LINE-1:0] ram_wr_addr;
  logic [BEATS_PER_LINE-1:0][RAM_W-1:0] ram_wr_data;
  logic [BEATS_PER_LINE-1:0] ram_rd_en;
  wb_slot_t [BEATS_PER_LINE-1:0] ram_rd_addr;
  logic [BEATS_PER_LINE-1:0][RAM_W-1:0] ram_rd_data;
  logic wq_pop_valid;
  wb_slot_t wq_head;
  logic w_rd_beat_q;
  logic w_inflight_q;
  logic w_inflight_beat_q;
  logic w_rd_want;
  logic w_rd_go;
  logic w_wait_q;
  logic [W_DATA_CNT_W-1:0] w_data_count;
  w_entry_t w_head;

  // BEAT RAMS
  // Each beat has its own RAM of data and strobes, so the data unit moves a whole line in one cycle while
  // W and the writers take one beat a cycle. A staged beat and a victim line never write in one cycle.
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_beat_ram
    logic beat_write;

    assign beat_write = beat_wr_valid && (beat_wr_index == 1'(beat));
    assign ram_wr_en[beat] = beat_write || line_wr_valid;
    assign ram_wr_addr[beat] = beat_write ? beat_wr_slot : line_wr_slot;
    assign ram_wr_data[beat] = beat_write ? {beat_wr_strb, beat_wr_data} : {strb_t'('1), line_wr_data[beat]};
    assign ram_rd_en[beat] = line_rd_valid || (w_rd_go && (w_rd_beat_q == 1'(beat)));
    assign ram_rd_addr[beat] = line_rd_valid ? line_rd_slot : wq_head;

    rwz_ram_1r1w #(
        .DEPTH(WB_SLOTS),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en[beat]),
        .rd_addr(ram_rd_addr[beat]),
        .rd_data(ram_rd_data[beat]),
        .wr_en  (ram_wr_en[beat]),
        .wr_addr(ram_wr_addr[beat]),
        .wr_data(ram_wr_data[beat]),
        .wr_mask('1)
    );

    assign line_rd_data[beat] = ram_rd_data[beat][BEAT_W-1:0];
    assign line_rd_strb[beat*AXI_STRB_W+:AXI_STRB_W] = ram_rd_data[beat][RAM_W-1:BEAT_W];
  end

  // W SLOT ORDER
  // occupancy not needed
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH(WB_SLOT_W),
      .DEPTH(W_SLOT_DEPTH)
  ) u_w_slot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(issue_ready),
      .push_data (issue_slot),
      .pop_valid (wq_pop_valid),
      .pop_ready (w_rd_go && w_rd_beat_q),
      .pop_data  (wq_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W BEAT READ
  // The data FIFO is never pushed without room, because a read issues only when the FIFO and the read in
  // flight leave space. A data unit read takes both RAMs and W waits, but only for one cycle.
  assign w_rd_want = wq_pop_valid &&
      ((w_data_count + W_DATA_CNT_W'(w_inflight_q)) < W_DATA_CNT_W'(W_DATA_DEPTH));
  assign w_rd_go = w_rd_want && !line_rd_valid;
  assign w_first = w_rd_want && w_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_rd_beat_q <= 1'b0;
      w_inflight_q <= 1'b0;
      w_inflight_beat_q <= 1'b0;
      w_wait_q <= 1'b0;
    end else begin
      if (w_rd_go) begin
        w_rd_beat_q <= !w_rd_beat_q;
      end
      w_inflight_q <= w_rd_go;
      w_inflight_beat_q <= w_rd_beat_q;
      w_wait_q <= w_rd_want && line_rd_valid;
    end
  end

  // room by construction
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DATA_DEPTH)
  ) u_w_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_inflight_q),
      .push_ready(),
      .push_data ({w_inflight_beat_q, ram_rd_data[w_inflight_beat_q]}),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_data_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_wdata = w_head.data;
  assign m_axi_wlast = w_head.last;
  assign m_axi_wstrb = w_head.strb;

endmodule
