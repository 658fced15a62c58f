// Writeback buffer of one bank: slots, per-line write order and the AXI write channels.
module rwz_mem_wb_buf
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,   // out of reset for a clock edge

    // WRITERS
    input  logic     ing_mem_wb_valid,
    input  wb_beat_t ing_mem_wb,
    output logic     mem_ing_wb_ready,
    input  logic     snp_mem_wb_valid,
    input  wb_beat_t snp_mem_wb,
    output logic     mem_snp_wb_ready,

    // READ ORDERING
    input  line_addr_t s3_check_line,
    output logic       s3_check_hit,       // an earlier write to the line is not yet acknowledged
    output wb_slot_t   s3_check_slot,      // the youngest such write
    input  line_addr_t trk_check_line,
    output logic       trk_check_hit,
    output wb_slot_t   trk_check_slot,
    output logic       wb_free_valid,
    output wb_slot_t   wb_free_slot,
    output line_addr_t wb_alloc_line,
    input  logic       wb_alloc_rd_hit,
    input  trk_idx_t   wb_alloc_rd_entry,
    input  logic       rd_done_valid,
    input  trk_idx_t   rd_done_entry,

    // AXI4 WRITE CHANNELS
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

    // STATUS AND ERRORS
    output logic       wb_err_valid,
    output line_addr_t wb_err_line,
    input  logic       wb_err_ready,
    output logic       wb_idle
);

  localparam int unsigned RAM_DEPTH = WB_SLOTS * BEATS_PER_LINE;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned W_SLOT_DEPTH = 4;
  localparam int unsigned W_DATA_DEPTH = 4;
  localparam int unsigned W_DATA_CNT_W = $clog2(W_DATA_DEPTH + 1);
  localparam int unsigned B_DEPTH = 2;

  typedef logic [WB_SLOTS-1:0] slot_vec_t;

  typedef struct packed {
    logic     bad;
    wb_slot_t slot;
  } b_entry_t;

  typedef struct packed {
    logic  last;
    beat_t data;
  } w_entry_t;

  function automatic wb_slot_t encode_slot(input slot_vec_t onehot);
    encode_slot = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (onehot[i]) begin
        encode_slot |= wb_slot_t'(i);
      end
    end
  endfunction

  // SLOT TABLE
  slot_vec_t slot_valid_q;  // taken on beat 0, freed on B
  slot_vec_t slot_full_q;  // both beats written
  slot_vec_t slot_issued_q;  // AW loaded
  slot_vec_t slot_tail_q;  // youngest write of its line
  slot_vec_t slot_dep_valid_q;  // waits for the B of an earlier write to the line
  slot_vec_t slot_rd_dep_valid_q;  // waits for an earlier read of the line
  wb_slot_t slot_dep_q[WB_SLOTS];
  trk_idx_t slot_rd_dep_q[WB_SLOTS];
  line_addr_t slot_line_q[WB_SLOTS];

  // WRITER PORT
  logic ing_open_q;
  logic snp_open_q;
  wb_slot_t ing_slot_q;
  wb_slot_t snp_slot_q;
  logic prio_snp_q;
  logic free_any;
  wb_slot_t free_slot;
  logic ing_start_ok;
  logic snp_start_ok;
  logic ing_beat;
  logic snp_beat;
  logic alloc_valid;
  line_addr_t alloc_line;
  slot_vec_t alloc_match;
  logic fill_valid;
  wb_slot_t fill_slot;
  logic ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  beat_t ram_wr_data;

  // RELEASE ON B
  logic b_push_ready;
  logic b_pop_valid;
  logic b_pop;
  b_entry_t b_head;
  b_entry_t b_push_data;
  slot_vec_t free_onehot;
  logic err_valid_q;
  line_addr_t err_line_q;

  // AW ISSUE
  slot_vec_t issue_ready;
  logic [WB_SLOT_W-1:0] issue_idx;
  logic issue_any;
  logic aw_free;
  logic issue;
  logic aw_valid_q;
  wb_slot_t aw_slot_q;
  line_addr_t aw_line_q;

  // W DATA
  logic wq_push_ready;
  logic wq_pop_valid;
  wb_slot_t wq_head;
  logic w_rd_beat_q;
  logic w_inflight_q;
  logic w_inflight_last_q;
  logic w_rd_go;
  logic [W_DATA_CNT_W-1:0] w_data_count;
  w_entry_t w_head;
  beat_t ram_rd_data;

  // FREE SLOT
  always_comb begin
    free_slot = '0;
    for (int i = WB_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid_q[i]) begin
        free_slot = wb_slot_t'(i);
      end
    end
  end

  assign free_any = !(&slot_valid_q);

  // WRITER ARBITRATION
  // A writer that took beat 0 keeps the port until its beat 1, so a line is never split across writers.
  assign ing_start_ok = live && !ing_open_q && !snp_open_q && free_any && (!snp_mem_wb_valid || !prio_snp_q);
  assign snp_start_ok = live && !ing_open_q && !snp_open_q && free_any && (!ing_mem_wb_valid || prio_snp_q);
  assign mem_ing_wb_ready = ing_open_q || ing_start_ok;
  assign mem_snp_wb_ready = snp_open_q || snp_start_ok;
  assign ing_beat = ing_mem_wb_valid && mem_ing_wb_ready;
  assign snp_beat = snp_mem_wb_valid && mem_snp_wb_ready;

  assign alloc_valid = (ing_beat && !ing_open_q) || (snp_beat && !snp_open_q);
  assign alloc_line = ing_beat ? ing_mem_wb.line : snp_mem_wb.line;
  assign wb_alloc_line = alloc_line;
  assign fill_valid = (ing_beat && ing_open_q) || (snp_beat && snp_open_q);
  assign fill_slot = ing_open_q ? ing_slot_q : snp_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_open_q <= 1'b0;
      snp_open_q <= 1'b0;
      prio_snp_q <= 1'b0;
    end else begin
      if (ing_beat) begin
        ing_open_q <= !ing_open_q;
      end
      if (snp_beat) begin
        snp_open_q <= !snp_open_q;
      end
      if (alloc_valid) begin
        prio_snp_q <= ing_beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ing_beat && !ing_open_q) begin
      ing_slot_q <= free_slot;
    end
    if (snp_beat && !snp_open_q) begin
      snp_slot_q <= free_slot;
    end
  end

  // Beats are paired by the open flags, and the writers' last flags are only checked.
  logic unused_last;

  assign unused_last = ing_mem_wb.last ^ snp_mem_wb.last;

  // BUFFER RAM
  assign ram_wr_en   = ing_beat || snp_beat;
  assign ram_wr_addr = alloc_valid ? {free_slot, 1'b0} : {fill_slot, 1'b1};
  assign ram_wr_data = ing_beat ? ing_mem_wb.data : snp_mem_wb.data;

  rwz_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (w_rd_go),
      .rd_addr({wq_head, w_rd_beat_q}),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask('1)
  );

  // LINE MATCH
  // A slot released this cycle is left out, so no new dependency is recorded on it.
  always_comb begin
    alloc_match = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      alloc_match[i] = slot_tail_q[i] && !free_onehot[i] && (slot_line_q[i] == alloc_line);
    end
  end

  // Each read source has its own compare, so the late S3 valid only selects between results.
  slot_vec_t s3_match;
  slot_vec_t trk_match;

  always_comb begin
    s3_match  = '0;
    trk_match = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      s3_match[i]  = slot_tail_q[i] && !free_onehot[i] && (slot_line_q[i] == s3_check_line);
      trk_match[i] = slot_tail_q[i] && !free_onehot[i] && (slot_line_q[i] == trk_check_line);
    end
  end

  assign s3_check_hit   = (s3_match != '0);
  assign s3_check_slot  = encode_slot(s3_match);
  assign trk_check_hit  = (trk_match != '0);
  assign trk_check_slot = encode_slot(trk_match);

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_full_q <= '0;
      slot_issued_q <= '0;
      slot_tail_q <= '0;
      slot_dep_valid_q <= '0;
      slot_rd_dep_valid_q <= '0;
    end else begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        if (b_pop && (slot_dep_q[i] == b_head.slot)) begin
          slot_dep_valid_q[i] <= 1'b0;
        end
        if (rd_done_valid && (slot_rd_dep_q[i] == rd_done_entry)) begin
          slot_rd_dep_valid_q[i] <= 1'b0;
        end
      end
      if (b_pop) begin
        slot_valid_q[b_head.slot]  <= 1'b0;
        slot_full_q[b_head.slot]   <= 1'b0;
        slot_issued_q[b_head.slot] <= 1'b0;
        slot_tail_q[b_head.slot]   <= 1'b0;
      end
      if (alloc_valid) begin
        slot_tail_q <= (slot_tail_q & ~alloc_match & ~free_onehot) | (slot_vec_t'(1) << free_slot);
        slot_valid_q[free_slot] <= 1'b1;
        slot_dep_valid_q[free_slot] <= (alloc_match != '0);
        slot_rd_dep_valid_q[free_slot] <= wb_alloc_rd_hit;
      end
      if (fill_valid) begin
        slot_full_q[fill_slot] <= 1'b1;
      end
      if (issue) begin
        slot_issued_q[issue_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      slot_line_q[free_slot] <= alloc_line;
      slot_dep_q[free_slot] <= encode_slot(alloc_match);
      slot_rd_dep_q[free_slot] <= wb_alloc_rd_entry;
    end
  end

  // AW ISSUE
  assign issue_ready = slot_full_q & ~slot_issued_q & ~slot_dep_valid_q & ~slot_rd_dep_valid_q;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign issue = issue_any && aw_free && wq_push_ready;

  // Only the index of the grant is used.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_rr_arb #(
      .N(WB_SLOTS)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (issue_ready),
      .advance    (issue),
      .grant      (),
      .grant_idx  (issue_idx),
      .grant_valid(issue_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_slot_q <= issue_idx;
      aw_line_q <= slot_line_q[issue_idx];
    end
  end

  assign m_axi_awid = MEM_ID_W'(aw_slot_q);
  assign m_axi_awaddr = {aw_line_q, LINE_OFFSET_W'(0)};
  assign m_axi_awlen = 8'(BEATS_PER_LINE - 1);
  assign m_axi_awsize = 3'($clog2(AXI_STRB_W));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid_q;

  // W SLOT ORDER
  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH(WB_SLOT_W),
      .DEPTH(W_SLOT_DEPTH)
  ) u_w_slot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(wq_push_ready),
      .push_data (issue_idx),
      .pop_valid (wq_pop_valid),
      .pop_ready (w_rd_go && w_rd_beat_q),
      .pop_data  (wq_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W BEAT READ
  // The data FIFO is never pushed without room, because a read issues only when the FIFO and the read in flight leave space.
  assign w_rd_go = wq_pop_valid && ((w_data_count + W_DATA_CNT_W'(w_inflight_q)) < W_DATA_CNT_W'(W_DATA_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_rd_beat_q <= 1'b0;
      w_inflight_q <= 1'b0;
      w_inflight_last_q <= 1'b0;
    end else begin
      if (w_rd_go) begin
        w_rd_beat_q <= !w_rd_beat_q;
      end
      w_inflight_q <= w_rd_go;
      w_inflight_last_q <= w_rd_beat_q;
    end
  end

  // The data FIFO has room by construction, so its push ready is not used.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DATA_DEPTH)
  ) u_w_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_inflight_q),
      .push_ready(),
      .push_data ({w_inflight_last_q, ram_rd_data}),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_data_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_wdata = w_head.data;
  assign m_axi_wlast = w_head.last;
  assign m_axi_wstrb = '1;

  // B RESPONSES
  // A failed write is held back while the previous error waits for the log, so no error is lost.
  assign b_push_data = '{bad: (m_axi_bresp != AXI_RESP_OKAY), slot: m_axi_bid[WB_SLOT_W-1:0]};
  assign m_axi_bready = live && b_push_ready;
  assign b_pop = b_pop_valid && !(b_head.bad && err_valid_q);
  assign wb_free_valid = b_pop;
  assign wb_free_slot = b_head.slot;
  assign free_onehot = b_pop ? (slot_vec_t'(1) << b_head.slot) : '0;

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_bvalid && live),
      .push_ready(b_push_ready),
      .push_data (b_push_data),
      .pop_valid (b_pop_valid),
      .pop_ready (b_pop),
      .pop_data  (b_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else if (b_pop && b_head.bad) begin
      err_valid_q <= 1'b1;
    end else if (wb_err_ready) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop && b_head.bad) begin
      err_line_q <= slot_line_q[b_head.slot];
    end
  end

  assign wb_err_valid = err_valid_q;
  assign wb_err_line = err_line_q;
  assign wb_idle = (slot_valid_q == '0) && !err_valid_q;

endmodule
