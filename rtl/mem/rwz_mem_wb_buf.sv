// Writeback buffer and AXI write channels of one bank.
module rwz_mem_wb_buf
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,   // live after first edge

    // WRITERS
    input  logic         ing_mem_wb_valid,
    input  wb_beat_t     ing_mem_wb,
    output logic         mem_ing_wb_ready,
    input  logic         snp_mem_wb_valid,
    input  wb_beat_t     snp_mem_wb,
    output logic         mem_snp_wb_ready,
    input  logic         byp_mem_wb_valid,
    input  byp_wb_beat_t byp_mem_wb,
    output logic         mem_byp_wb_ready,

    // BYPASS PIECES
    output logic       mem_trk_byp_wr_done_valid,
    output trk_idx_t   mem_trk_byp_wr_done_entry,
    output logic       mem_byp_b_valid,
    output byp_bresp_t mem_byp_b,

    // READ ORDERING
    input  line_addr_t s3_check_line,
    output logic       s3_check_hit,     // earlier write awaits B
    output wb_slot_t   s3_check_slot,    // the youngest such write
    input  line_addr_t trk_check_line,
    output logic       trk_check_hit,
    output wb_slot_t   trk_check_slot,
    output logic       wb_free_valid,
    output wb_slot_t   wb_free_slot,
    output line_addr_t wb_dep_line,
    input  logic       wb_dep_rd_hit,
    input  trk_idx_t   wb_dep_rd_entry,
    input  logic       rd_done_valid,
    input  trk_idx_t   rd_done_entry,

    // AXI4 WRITE CHANNELS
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

    // STATUS AND ERRORS
    output logic       wb_err_valid,
    output line_addr_t wb_err_line
);

  localparam int unsigned RAM_DEPTH = WB_SLOTS * BEATS_PER_LINE;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_W = AXI_STRB_W + BEAT_W;
  localparam int unsigned W_SLOT_DEPTH = 4;
  localparam int unsigned W_DATA_DEPTH = 4;
  localparam int unsigned W_DATA_CNT_W = $clog2(W_DATA_DEPTH + 1);
  localparam int unsigned B_DEPTH = 2;
  localparam int unsigned WRITERS = 3;

  typedef logic [WB_SLOTS-1:0] slot_vec_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef enum logic [1:0] {
    WRITER_ING = 2'd0,
    WRITER_SNP = 2'd1,
    WRITER_BYP = 2'd2
  } writer_e;

  typedef struct packed {
    logic     bad;
    wb_slot_t slot;
  } b_entry_t;

  typedef struct packed {
    logic  last;
    strb_t strb;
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
  slot_vec_t slot_valid_q;  // beat 0 to B
  slot_vec_t slot_full_q;  // both beats written
  slot_vec_t slot_issued_q;  // AW loaded
  slot_vec_t slot_tail_q;  // youngest write of its line
  slot_vec_t slot_dep_valid_q;  // waits for earlier B
  slot_vec_t slot_rd_dep_valid_q;  // waits for earlier read
  slot_vec_t slot_byp_q;  // bypass piece
  wb_slot_t slot_dep_q[WB_SLOTS];
  trk_idx_t slot_rd_dep_q[WB_SLOTS];
  line_addr_t slot_line_q[WB_SLOTS];
  byp_piece_idx_t slot_piece_q[WB_SLOTS];

  // WRITER PORT
  logic [WRITERS-1:0] writer_valid;
  logic [WRITERS:0] writer_valid_padded;  // four entries, so a two-bit writer index never reads past the end
  logic [WRITERS-1:0] writer_ready;
  logic open_q;
  writer_e open_writer_q;
  writer_e last_writer_q;
  wb_slot_t open_slot_q;
  writer_e start_writer;
  logic start_any;
  logic free_any;
  wb_slot_t free_slot;
  logic beat_valid;
  byp_wb_beat_t beat_in;
  logic alloc_valid;
  logic fill_valid;
  logic ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [RAM_W-1:0] ram_wr_data;

  // BEAT STAGE
  logic stage_valid_q;
  logic stage_first_q;  // beat 0, takes a slot
  logic stage_byp_q;
  byp_wb_beat_t stage_q;
  slot_vec_t dep_match;

  // BYPASS NOTICES
  logic byp_done_valid_q;
  trk_idx_t byp_done_entry_q;
  logic byp_b_valid_q;
  byp_bresp_t byp_b_q;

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
  slot_vec_t pick_req;
  slot_vec_t pick_grant;
  wb_slot_t pick_idx;
  logic pick_any;
  logic pick_load;
  logic next_valid_q;  // slot picked for the next AW
  slot_vec_t next_grant_q;
  wb_slot_t next_slot_q;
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
  logic [RAM_W-1:0] ram_rd_data;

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
  // A writer that took beat 0 keeps the port until its beat 1, so a line is never split across writers
  // and two allocations are always at least two cycles apart. The writer after the last one to start
  // has priority.
  assign writer_valid = {byp_mem_wb_valid, snp_mem_wb_valid, ing_mem_wb_valid};

  writer_e first_writer;
  writer_e second_writer;

  always_comb begin
    unique case (last_writer_q)
      WRITER_ING: begin
        first_writer  = WRITER_SNP;
        second_writer = WRITER_BYP;
      end
      WRITER_SNP: begin
        first_writer  = WRITER_BYP;
        second_writer = WRITER_ING;
      end
      default: begin
        first_writer  = WRITER_ING;
        second_writer = WRITER_SNP;
      end
    endcase
  end

  assign start_any = (writer_valid != '0);
  assign writer_valid_padded = {1'b0, writer_valid};

  always_comb begin
    if (writer_valid_padded[first_writer]) begin
      start_writer = first_writer;
    end else if (writer_valid_padded[second_writer]) begin
      start_writer = second_writer;
    end else begin
      start_writer = last_writer_q;
    end
  end

  always_comb begin
    writer_ready = '0;
    if (live && open_q) begin
      writer_ready[open_writer_q] = 1'b1;
    end else if (live && free_any && start_any) begin
      writer_ready[start_writer] = 1'b1;
    end
  end

  assign mem_ing_wb_ready = writer_ready[WRITER_ING];
  assign mem_snp_wb_ready = writer_ready[WRITER_SNP];
  assign mem_byp_wb_ready = writer_ready[WRITER_BYP];

  always_comb begin
    beat_valid = 1'b0;
    beat_in = '{
        entry: '0,
        piece: '0,
        line: ing_mem_wb.line,
        last: 1'b0,
        llc_keep: 1'b0,
        strb: '1,
        data: ing_mem_wb.data
    };
    if (writer_ready[WRITER_ING] && ing_mem_wb_valid) begin
      beat_valid = 1'b1;
    end
    if (writer_ready[WRITER_SNP] && snp_mem_wb_valid) begin
      beat_valid   = 1'b1;
      beat_in.line = snp_mem_wb.line;
      beat_in.data = snp_mem_wb.data;
    end
    if (writer_ready[WRITER_BYP] && byp_mem_wb_valid) begin
      beat_valid = 1'b1;
      beat_in = byp_mem_wb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_writer_q <= WRITER_ING;
      last_writer_q <= WRITER_BYP;
    end else begin
      if (beat_valid) begin
        open_q <= !open_q;
      end
      if (beat_valid && !open_q) begin
        open_writer_q <= start_writer;
        last_writer_q <= start_writer;
      end
    end
  end

  // Beats are paired by the open flag, and the writers' last flags are only checked.
  logic unused_last;

  assign unused_last = ing_mem_wb.last ^ snp_mem_wb.last ^ stage_q.last;

  // BEAT STAGE
  // Every beat is registered before it takes a slot, so the writers' valid and payload reach only this
  // register. The write counts as arrived in its handshake cycle. In the stage cycle a read is matched
  // against the staged line, and the slot's waits are computed from registered state, so a read arriving
  // up to the handshake cycle is older and a read from the stage cycle on is younger.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_first_q <= 1'b0;
      stage_byp_q   <= 1'b0;
    end else begin
      stage_valid_q <= beat_valid;
      stage_first_q <= beat_valid && !open_q;
      stage_byp_q   <= writer_ready[WRITER_BYP];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      stage_q <= beat_in;
    end
  end

  assign alloc_valid = stage_valid_q && stage_first_q;
  assign fill_valid  = stage_valid_q && !stage_first_q;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      open_slot_q <= free_slot;
    end
  end

  // BUFFER RAM
  // Coherent writes carry all strobes. Bypass strobes are stored beside the data and reach W unchanged.
  assign ram_wr_en   = stage_valid_q;
  assign ram_wr_addr = alloc_valid ? {free_slot, 1'b0} : {open_slot_q, 1'b1};
  assign ram_wr_data = {stage_q.strb, stage_q.data};

  rwz_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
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

  // BYPASS NOTICES
  // A piece is done for the tracker once its second beat is in the buffer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_done_valid_q <= 1'b0;
      byp_b_valid_q <= 1'b0;
    end else begin
      byp_done_valid_q <= fill_valid && stage_byp_q;
      byp_b_valid_q <= b_pop && slot_byp_q[b_head.slot];
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid && stage_byp_q) begin
      byp_done_entry_q <= stage_q.entry;
    end
    if (b_pop) begin
      byp_b_q <= '{piece: slot_piece_q[b_head.slot], err: b_head.bad};
    end
  end

  assign mem_trk_byp_wr_done_valid = byp_done_valid_q;
  assign mem_trk_byp_wr_done_entry = byp_done_entry_q;
  assign mem_byp_b_valid = byp_b_valid_q;
  assign mem_byp_b = byp_b_q;

  // SAME-LINE WAITS
  // A slot released this cycle is left out, so no new dependency is recorded on it.
  assign wb_dep_line = stage_q.line;

  always_comb begin
    dep_match = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      dep_match[i] = slot_tail_q[i] && !free_onehot[i] && (slot_line_q[i] == stage_q.line);
    end
  end

  // READ ORDER CHECK
  // Each read source has its own compare, so the late S3 valid only selects between results. A staged
  // beat 0 is the youngest write of its line and takes the free slot in this cycle.
  slot_vec_t s3_match;
  slot_vec_t trk_match;
  logic s3_stage_hit;
  logic trk_stage_hit;

  always_comb begin
    s3_match  = '0;
    trk_match = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      s3_match[i]  = slot_tail_q[i] && !free_onehot[i] && (slot_line_q[i] == s3_check_line);
      trk_match[i] = slot_tail_q[i] && !free_onehot[i] && (slot_line_q[i] == trk_check_line);
    end
  end

  assign s3_stage_hit   = alloc_valid && (stage_q.line == s3_check_line);
  assign trk_stage_hit  = alloc_valid && (stage_q.line == trk_check_line);
  assign s3_check_hit   = s3_stage_hit || (s3_match != '0);
  assign s3_check_slot  = s3_stage_hit ? free_slot : encode_slot(s3_match);
  assign trk_check_hit  = trk_stage_hit || (trk_match != '0);
  assign trk_check_slot = trk_stage_hit ? free_slot : encode_slot(trk_match);

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_full_q <= '0;
      slot_issued_q <= '0;
      slot_tail_q <= '0;
      slot_dep_valid_q <= '0;
      slot_rd_dep_valid_q <= '0;
      slot_byp_q <= '0;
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
        slot_tail_q <= (slot_tail_q & ~dep_match & ~free_onehot) | (slot_vec_t'(1) << free_slot);
        slot_valid_q[free_slot] <= 1'b1;
        slot_dep_valid_q[free_slot] <= (dep_match != '0);
        slot_rd_dep_valid_q[free_slot] <= wb_dep_rd_hit;
        slot_byp_q[free_slot] <= stage_byp_q;
      end
      if (fill_valid) begin
        slot_full_q[open_slot_q] <= 1'b1;
      end
      if (issue) begin
        slot_issued_q[next_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      slot_line_q[free_slot] <= stage_q.line;
      slot_piece_q[free_slot] <= stage_q.piece;
      slot_dep_q[free_slot] <= encode_slot(dep_match);
      slot_rd_dep_q[free_slot] <= wb_dep_rd_entry;
    end
  end

  // AW ISSUE
  // The next slot is picked a cycle ahead and held in a register, so the round-robin pick reaches only
  // that register and not the AW line mux. A picked slot stays ready until it issues, because nothing
  // else clears a ready bit, and the slot on hold is left out of the next pick.
  assign issue_ready = slot_full_q & ~slot_issued_q & ~slot_dep_valid_q & ~slot_rd_dep_valid_q;
  assign pick_req = issue_ready & ~next_grant_q;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign issue = next_valid_q && aw_free && wq_push_ready;
  assign pick_load = !next_valid_q || issue;

  rwz_group_rr_arb #(
      .N         (WB_SLOTS),
      .GROUP_SIZE(8)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_req),
      .advance    (pick_load),
      .grant      (pick_grant),
      .grant_idx  (pick_idx),
      .grant_valid(pick_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_grant_q <= '0;
      next_slot_q  <= '0;
    end else if (pick_load) begin
      next_valid_q <= pick_any;
      next_grant_q <= pick_grant;
      next_slot_q  <= pick_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_slot_q <= next_slot_q;
      aw_line_q <= slot_line_q[next_slot_q];
    end
  end

  assign m_axi_awid = MEM_ID_W'(aw_slot_q);
  assign m_axi_awaddr = {aw_line_q, LINE_OFFSET_W'(0)};
  assign m_axi_awlen = AXI_LEN_W'(BEATS_PER_LINE - 1);
  assign m_axi_awsize = AXI_SIZE_W'($clog2(AXI_STRB_W));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid_q;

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
      .push_ready(wq_push_ready),
      .push_data (next_slot_q),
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
      .push_data ({w_inflight_last_q, ram_rd_data}),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_data_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_wdata = w_head.data;
  assign m_axi_wlast = w_head.last;
  assign m_axi_wstrb = w_head.strb;

  // B RESPONSES
  assign b_push_data = '{bad: (m_axi_bresp != AXI_RESP_OKAY), slot: m_axi_bid[WB_SLOT_W-1:0]};
  assign m_axi_bready = live && b_push_ready;
  assign b_pop = b_pop_valid;
  assign wb_free_valid = b_pop;
  assign wb_free_slot = b_head.slot;
  assign free_onehot = b_pop ? (slot_vec_t'(1) << b_head.slot) : '0;

  // occupancy not needed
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

  // WRITE ERRORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= b_pop && b_head.bad;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop && b_head.bad) begin
      err_line_q <= slot_line_q[b_head.slot];
    end
  end

  assign wb_err_valid = err_valid_q;
  assign wb_err_line  = err_line_q;

endmodule
