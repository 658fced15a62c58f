// Assertions on the memory master.
module rwz_mem_master_chk
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // READS
    input logic         pipe_mem_rd_valid_s3,
    input mem_rd_req_t  pipe_mem_rd_s3,
    input logic         trk_mem_rd_valid,
    input mem_rd_req_t  trk_mem_rd,
    input logic         mem_trk_rd_ready,
    input logic         mem_trk_rd_done_valid,
    input mem_rd_done_t mem_trk_rd_done,

    // WRITEBACK BUFFER
    input logic     ing_mem_wb_valid,
    input wb_beat_t ing_mem_wb,
    input logic     mem_ing_wb_ready,
    input wb_slot_t mem_ing_wb_slot,
    input logic     snp_mem_wb_valid,
    input wb_beat_t snp_mem_wb,
    input logic     mem_snp_wb_ready,

    // BYPASS PIECES
    input logic         byp_mem_wb_valid,
    input byp_wb_beat_t byp_mem_wb,
    input logic         mem_byp_wb_ready,
    input logic         mem_trk_byp_wr_done_valid,
    input trk_idx_t     mem_trk_byp_wr_done_entry,
    input logic         mem_byp_b_valid,
    input byp_bresp_t   mem_byp_b,
    input logic         mem_byp_r_valid,
    input byp_rbeat_t   mem_byp_r,

    // SLICE SLOTS
    input logic     [1:0] mem_pipe_wb_free,
    input wb_slot_t [1:0] mem_pipe_wb_slot,
    input logic     [1:0] pipe_mem_wb_may_take_s3,
    input logic     [1:0] pipe_mem_wb_take_valid_s3,
    input wb_take_t [1:0] pipe_mem_wb_take_s3,
    input logic     [1:0] pipe_mem_wb_join_valid_s3,
    input wb_join_t [1:0] pipe_mem_wb_join_s3,
    input logic     [1:0] mem_trk_wb_kept_valid,
    input wb_kept_t [1:0] mem_trk_wb_kept,

    // DATA UNIT
    input logic                           mem_llc_r_valid,
    input llc_r_beat_t                    mem_llc_r,
    input logic                           llc_mem_r_ready,
    input logic                           llc_mem_ldb_valid,
    input llc_ldb_wr_t                    llc_mem_ldb,
    input logic                           mem_llc_ldb_ready,
    input logic                           llc_mem_wb_rd_valid,
    input wb_slot_t                       llc_mem_wb_rd_slot,
    input logic                           mem_llc_wb_rd_ready,
    input logic                           llc_mem_wb_wr_valid,
    input llc_wb_wr_t                     llc_mem_wb_wr,
    input logic                           mem_llc_wb_wr_ready,
    input logic           [SUBARRAYS-1:0] llc_mem_rd_done_valid,
    input llc_data_done_t [SUBARRAYS-1:0] llc_mem_rd_done,
    input logic           [SUBARRAYS-1:0] llc_mem_wr_done_valid,
    input llc_data_done_t [SUBARRAYS-1:0] llc_mem_wr_done,

    // CMD_DONE SNAPSHOT
    input logic rcfg_mem_wb_snap,
    input logic mem_rcfg_wb_snap_busy,

    // AXI4 MASTER
    input logic [   MEM_ID_W-1:0] m_axi_awid,
    input logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [  AXI_LEN_W-1:0] m_axi_awlen,
    input logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    input logic [AXI_BURST_W-1:0] m_axi_awburst,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [ AXI_DATA_W-1:0] m_axi_wdata,
    input logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic [   MEM_ID_W-1:0] m_axi_bid,
    input logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [   MEM_ID_W-1:0] m_axi_arid,
    input logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [  AXI_LEN_W-1:0] m_axi_arlen,
    input logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    input logic [AXI_BURST_W-1:0] m_axi_arburst,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [   MEM_ID_W-1:0] m_axi_rid,
    input logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input logic [ AXI_RESP_W-1:0] m_axi_rresp,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,

    // internal
    input logic rd_idle,
    input logic r_idle,
    input logic wb_idle,
    input logic wb_next_ready,  // slot picked for the next AW is ready
    input logic rd_err_valid_q
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // IDLE
  // idle flag for the testbench
  logic mem_idle;

  assign mem_idle = rd_idle && r_idle && wb_idle && !rd_err_valid_q;

  localparam int unsigned RECORDS = 256;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned AW_W_SKEW_MAX = 8;

  typedef logic [SEQ_W-1:0] seq_t;

  // Data, the read error flag and the upper ID bits of a small build are not checked here, nor the fields
  // of slice ports that other checks cover.
  logic unused_data;

  assign unused_data = ^{mem_trk_rd_done.err, ing_mem_wb.data, snp_mem_wb.data, m_axi_rid, byp_mem_wb.data,
      byp_mem_wb.strb, mem_byp_r.err, mem_byp_r.data, m_axi_rdata, m_axi_rresp, ing_mem_wb.entry,
      snp_mem_wb.entry, trk_mem_rd.llc_hit, mem_llc_r.err, mem_llc_r.beat, mem_llc_r.data, llc_mem_ldb.data,
      llc_mem_wb_wr.err, llc_mem_wb_wr.data, mem_trk_wb_kept, llc_mem_rd_done, llc_mem_wr_done};

  // HANDSHAKES
  logic s3_arrive;
  logic s3_slice;  // bypass read served by the slice
  logic trk_arrive;
  logic ar_hs;
  logic r_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ing_hs;
  logic snp_hs;
  logic byp_hs;

  assign s3_arrive = pipe_mem_rd_valid_s3;
  assign s3_slice = pipe_mem_rd_valid_s3 && pipe_mem_rd_s3.llc_hit;
  assign trk_arrive = trk_mem_rd_valid && mem_trk_rd_ready;
  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs = m_axi_rvalid && m_axi_rready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs = m_axi_wvalid && m_axi_wready;
  assign b_hs = m_axi_bvalid && m_axi_bready;
  assign ing_hs = ing_mem_wb_valid && mem_ing_wb_ready;
  assign snp_hs = snp_mem_wb_valid && mem_snp_wb_ready;
  assign byp_hs = byp_mem_wb_valid && mem_byp_wb_ready;

  // Assertions are disabled by the asynchronous reset, which the linter reports as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // AXI VALID HELD
  ar_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  aw_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  w_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // AW PICK
  aw_pick_ready :
  assert property (@(posedge clk) disable iff (!checks_on) wb_next_ready);

  // BURST SHAPE
  ar_shape :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_axi_arvalid |-> (m_axi_arlen == 8'd1) && (m_axi_arsize == 3'd5) &&
      (m_axi_arburst == AXI_BURST_INCR) && (m_axi_araddr[LINE_OFFSET_W-1:0] == '0));
  aw_shape :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_axi_awvalid |-> (m_axi_awlen == 8'd1) && (m_axi_awsize == 3'd5) &&
      (m_axi_awburst == AXI_BURST_INCR) && (m_axi_awaddr[LINE_OFFSET_W-1:0] == '0));

  // READ ACCOUNTING
  trk_vec_t rd_pending_q;  // arrived, not yet done
  trk_vec_t rd_issued_q;  // AR taken, last R pending
  trk_vec_t rd_sent_q;  // AR accepted since arrival
  trk_vec_t rd_slice_q;  // served by the slice, no AR

  // PER-ENTRY FIELDS
  seq_t rd_seq_q[TRK_ENTRIES];
  line_addr_t rd_line_q[TRK_ENTRIES];

  trk_idx_t ar_entry;
  trk_idx_t r_entry;

  assign ar_entry = m_axi_arid[TRK_W-1:0];
  assign r_entry  = m_axi_rid[TRK_W-1:0];

  s3_never_waits :
  assert property (@(posedge clk) disable iff (!checks_on)
      pipe_mem_rd_valid_s3 && !pipe_mem_rd_s3.llc_hit |-> !mem_trk_rd_ready);
  read_queue_no_overflow_s3 :
  assert property (@(posedge clk) disable iff (!checks_on)
      s3_arrive |-> !rd_pending_q[pipe_mem_rd_s3.entry]);
  read_queue_no_overflow_trk :
  assert property (@(posedge clk) disable iff (!checks_on) trk_arrive |-> !rd_pending_q[trk_mem_rd.entry]);
  ar_for_queued_read :
  assert property (@(posedge clk) disable iff (!checks_on)
      ar_hs |-> rd_pending_q[ar_entry] && !rd_issued_q[ar_entry] && !rd_slice_q[ar_entry] &&
      (m_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W] == rd_line_q[ar_entry]));
  one_read_per_id :
  assert property (@(posedge clk) disable iff (!checks_on) ar_hs |-> !rd_issued_q[ar_entry]);
  done_after_read :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_trk_rd_done_valid |-> rd_pending_q[mem_trk_rd_done.entry] &&
      !rd_issued_q[mem_trk_rd_done.entry]);
  r_for_issued_read :
  assert property (@(posedge clk) disable iff (!checks_on) r_hs |-> rd_issued_q[r_entry]);
  no_read_dropped :
  assert property (@(posedge clk) disable iff (!checks_on) mem_idle |-> (rd_pending_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= '0;
      rd_issued_q  <= '0;
      rd_sent_q    <= '0;
      rd_slice_q   <= '0;
    end else begin
      if (mem_trk_rd_done_valid) begin
        rd_pending_q[mem_trk_rd_done.entry] <= 1'b0;
      end
      if (s3_arrive) begin
        rd_pending_q[pipe_mem_rd_s3.entry] <= 1'b1;
      end
      if (trk_arrive) begin
        rd_pending_q[trk_mem_rd.entry] <= 1'b1;
      end
      if (r_hs && m_axi_rlast) begin
        rd_issued_q[r_entry] <= 1'b0;
      end
      if (ar_hs) begin
        rd_issued_q[ar_entry] <= 1'b1;
        rd_sent_q[ar_entry]   <= 1'b1;
      end
      if (s3_arrive) begin
        rd_sent_q[pipe_mem_rd_s3.entry] <= 1'b0;
        rd_slice_q[pipe_mem_rd_s3.entry] <= s3_slice;
      end
      if (trk_arrive) begin
        rd_slice_q[trk_mem_rd.entry] <= 1'b0;
      end
      if (trk_arrive) begin
        rd_sent_q[trk_mem_rd.entry] <= 1'b0;
      end
    end
  end

  // WRITE RECORDS
  // Writes are numbered in the order they join their line's memory order: on arrival for a beat that
  // is not kept, else at the S3 join or take, the arrival first and then lane 0 and lane 1. A read
  // arriving in the same cycle as a join counts as older.
  localparam int unsigned JOINS = 3;
  localparam int unsigned REC_W = $clog2(RECORDS);

  logic                                 wr_arrive;
  logic           [        JOINS-1:0]   join_valid;
  line_addr_t     [        JOINS-1:0]   join_line;
  seq_t           [        JOINS-1:0]   join_seq;
  logic           [        JOINS-1:0]   join_byp;
  seq_t                                 wr_seq_q;
  logic                                 rec_valid_q    [RECORDS];
  logic                                 rec_issued_q   [RECORDS];
  line_addr_t                           rec_line_q     [RECORDS];
  seq_t                                 rec_seq_q      [RECORDS];
  wb_slot_t                             rec_slot_q     [RECORDS];
  logic                                 aw_rec_found;
  logic           [$clog2(RECORDS)-1:0] aw_rec;
  logic                                 aw_rec_blocked;
  logic                                 ar_blocked;
  logic                                 b_rec_found;
  logic           [$clog2(RECORDS)-1:0] b_rec;
  line_addr_t                           aw_line;
  line_addr_t                           ar_line;
  logic                                 ing_open_q;
  logic                                 snp_open_q;
  logic                                 byp_open_q;
  logic                                 wr_arrive_byp;
  logic                                 rec_byp_q      [RECORDS];
  byp_piece_idx_t                       rec_piece_q    [RECORDS];

  assign wr_arrive = (ing_hs && !ing_open_q) || (snp_hs && !snp_open_q) || (byp_hs && !byp_open_q);
  assign wr_arrive_byp = byp_hs && !byp_open_q;
  assign join_valid[0] = (ing_hs && !ing_open_q && !ing_mem_wb.llc_keep) ||
      (snp_hs && !snp_open_q && !snp_mem_wb.llc_keep) || (byp_hs && !byp_open_q && !byp_mem_wb.llc_keep);
  assign join_line[0] = (ing_hs && !ing_open_q) ? ing_mem_wb.line :
      (snp_hs && !snp_open_q) ? snp_mem_wb.line : byp_mem_wb.line;
  assign join_byp[0] = wr_arrive_byp;
  for (genvar lane = 0; lane < 2; lane++) begin : g_join
    assign join_valid[lane+1] = pipe_mem_wb_take_valid_s3[lane] || pipe_mem_wb_join_valid_s3[lane];
    assign join_line[lane+1] = pipe_mem_wb_take_valid_s3[lane] ? pipe_mem_wb_take_s3[lane].line :
        pipe_mem_wb_join_s3[lane].line;
    assign join_byp[lane+1] = 1'b0;
  end

  always_comb begin
    seq_t next;
    next = wr_seq_q;
    for (int unsigned j = 0; j < JOINS; j++) begin
      join_seq[j] = next;
      next += seq_t'(join_valid[j]);
    end
  end
  assign aw_line = m_axi_awaddr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign ar_line = m_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W];

  always_comb begin
    aw_rec_found = 1'b0;
    aw_rec = '0;
    for (int unsigned i = 0; i < RECORDS; i++) begin
      if (rec_valid_q[i] && !rec_issued_q[i] && (rec_line_q[i] == aw_line) &&
          (!aw_rec_found || (rec_seq_q[i] < rec_seq_q[aw_rec]))) begin
        aw_rec_found = 1'b1;
        aw_rec = $clog2(RECORDS)'(i);
      end
    end
  end

  always_comb begin
    aw_rec_blocked = 1'b0;
    ar_blocked = 1'b0;
    b_rec_found = 1'b0;
    b_rec = '0;
    for (int unsigned i = 0; i < RECORDS; i++) begin
      if (rec_valid_q[i] && (rec_line_q[i] == aw_line) && (rec_seq_q[i] < rec_seq_q[aw_rec])) begin
        aw_rec_blocked = 1'b1;
      end
      if (rec_valid_q[i] && (rec_line_q[i] == ar_line) && (rec_seq_q[i] < rd_seq_q[ar_entry])) begin
        ar_blocked = 1'b1;
      end
      if (rec_valid_q[i] && rec_issued_q[i] && (rec_slot_q[i] == m_axi_bid[WB_SLOT_W-1:0])) begin
        b_rec_found = 1'b1;
        b_rec = $clog2(RECORDS)'(i);
      end
    end
  end

  // A read counts as older than a write that arrives in the same cycle. A read served by the slice does
  // not reach memory, so writes need not wait for it.
  logic aw_behind_read;

  always_comb begin
    aw_behind_read = 1'b0;
    for (int unsigned e = 0; e < TRK_ENTRIES; e++) begin
      if (rd_pending_q[e] && !rd_slice_q[e] && (rd_line_q[e] == aw_line) &&
          (rd_seq_q[e] <= rec_seq_q[aw_rec])) begin
        aw_behind_read = 1'b1;
      end
    end
  end

  for (genvar j = 0; j < JOINS; j++) begin : g_record_free
    write_record_free :
    assert property (@(posedge clk) disable iff (!checks_on)
        join_valid[j] |-> !rec_valid_q[join_seq[j][REC_W-1:0]]);
  end
  aw_for_buffered_write :
  assert property (@(posedge clk) disable iff (!checks_on) aw_hs |-> aw_rec_found);
  write_after_write_order :
  assert property (@(posedge clk) disable iff (!checks_on) aw_hs |-> !aw_rec_blocked);
  write_after_read_order :
  assert property (@(posedge clk) disable iff (!checks_on) aw_hs |-> !aw_behind_read);
  read_after_write_order :
  assert property (@(posedge clk) disable iff (!checks_on) ar_hs |-> !ar_blocked);
  b_for_issued_write :
  assert property (@(posedge clk) disable iff (!checks_on) b_hs |-> b_rec_found);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_q   <= '0;
      ing_open_q <= 1'b0;
      snp_open_q <= 1'b0;
      byp_open_q <= 1'b0;
      for (int unsigned i = 0; i < RECORDS; i++) begin
        rec_valid_q[i]  <= 1'b0;
        rec_issued_q[i] <= 1'b0;
      end
    end else begin
      if (ing_hs) begin
        ing_open_q <= !ing_open_q;
      end
      if (snp_hs) begin
        snp_open_q <= !snp_open_q;
      end
      if (byp_hs) begin
        byp_open_q <= !byp_open_q;
      end
      if (b_hs && b_rec_found) begin
        rec_valid_q[b_rec] <= 1'b0;
      end
      if (aw_hs && aw_rec_found) begin
        rec_issued_q[aw_rec] <= 1'b1;
      end
      wr_seq_q <= wr_seq_q + seq_t'($countones(join_valid));
      for (int unsigned j = 0; j < JOINS; j++) begin
        if (join_valid[j]) begin
          rec_valid_q[join_seq[j][REC_W-1:0]]  <= 1'b1;
          rec_issued_q[join_seq[j][REC_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < JOINS; j++) begin
      if (join_valid[j]) begin
        rec_line_q[join_seq[j][REC_W-1:0]]  <= join_line[j];
        rec_seq_q[join_seq[j][REC_W-1:0]]   <= join_seq[j];
        rec_byp_q[join_seq[j][REC_W-1:0]]   <= join_byp[j];
        rec_piece_q[join_seq[j][REC_W-1:0]] <= byp_mem_wb.piece;
      end
    end
    if (aw_hs) begin
      rec_slot_q[aw_rec] <= m_axi_awid[WB_SLOT_W-1:0];
    end
    if (s3_arrive) begin
      rd_seq_q[pipe_mem_rd_s3.entry]  <= wr_seq_q;
      rd_line_q[pipe_mem_rd_s3.entry] <= pipe_mem_rd_s3.line;
    end
    if (trk_arrive) begin
      rd_seq_q[trk_mem_rd.entry]  <= wr_seq_q;
      rd_line_q[trk_mem_rd.entry] <= trk_mem_rd.line;
    end
  end

  // READ PROGRESS
  // AR must not stay idle while a read waits with no earlier write to its line outstanding. The limit
  // allows for a B held back behind an error event, which the ports do not show.
  localparam int unsigned AR_IDLE_MAX = 8;

  logic read_stranded;
  trk_vec_t read_blocked;
  int unsigned ar_idle_q;

  always_comb begin
    read_stranded = 1'b0;
    read_blocked  = '0;
    for (int unsigned e = 0; e < TRK_ENTRIES; e++) begin
      for (int unsigned i = 0; i < RECORDS; i++) begin
        if (rec_valid_q[i] && (rec_line_q[i] == rd_line_q[e]) && (rec_seq_q[i] < rd_seq_q[e])) begin
          read_blocked[e] = 1'b1;
        end
      end
      if (rd_pending_q[e] && !rd_sent_q[e] && !rd_slice_q[e] && !read_blocked[e]) begin
        read_stranded = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_idle_q <= 0;
    end else if (read_stranded && !m_axi_arvalid) begin
      ar_idle_q <= ar_idle_q + 1;
    end else begin
      ar_idle_q <= 0;
    end
  end

  read_not_stranded :
  assert property (@(posedge clk) disable iff (!checks_on) ar_idle_q < AR_IDLE_MAX);

  // WRITER BEATS
  ing_last_on_beat_one :
  assert property (@(posedge clk) disable iff (!checks_on) ing_hs |-> (ing_mem_wb.last == ing_open_q));
  snp_last_on_beat_one :
  assert property (@(posedge clk) disable iff (!checks_on) snp_hs |-> (snp_mem_wb.last == snp_open_q));
  ing_line_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ing_hs && !ing_open_q |=> !ing_mem_wb_valid || (ing_mem_wb.line == $past(
      ing_mem_wb.line
  )));
  snp_line_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_hs && !snp_open_q |=> !snp_mem_wb_valid || (snp_mem_wb.line == $past(
      snp_mem_wb.line
  )));

  // W BEATS AGAINST AW
  logic w_beat_q;
  int   aw_count_q;
  int   w_line_count_q;

  w_last_on_beat_one :
  assert property (@(posedge clk) disable iff (!checks_on) w_hs |-> (m_axi_wlast == w_beat_q));
  w_not_far_ahead :
  assert property (@(posedge clk) disable iff (!checks_on)
      (w_line_count_q - aw_count_q) <= int'(AW_W_SKEW_MAX));
  aw_not_far_ahead :
  assert property (@(posedge clk) disable iff (!checks_on)
      (aw_count_q - w_line_count_q) <= int'(AW_W_SKEW_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
      aw_count_q <= 0;
      w_line_count_q <= 0;
    end else begin
      if (w_hs) begin
        w_beat_q <= !w_beat_q;
      end
      if (aw_hs) begin
        aw_count_q <= aw_count_q + 1;
      end
      if (w_hs && m_axi_wlast) begin
        w_line_count_q <= w_line_count_q + 1;
      end
    end
  end

  // SLOT CONSERVATION
  // Every writer's beat 0 takes the slot shown on mem_ing_wb_slot in its cycle.
  logic [WB_SLOTS-1:0] aw_outstanding_q;
  int                  slots_used_q;
  logic [1:0]          take_s3;
  logic [SUBARRAYS-1:0][1:0] done_frees;  // read done, then write done, of each sub-array
  int                  done_count;

  assign take_s3 = pipe_mem_wb_take_valid_s3;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_done_frees
    assign done_frees[sub][0] = llc_mem_rd_done_valid[sub] &&
        ((llc_mem_rd_done[sub].kind == LLC_OP_WRITE) || (llc_mem_rd_done[sub].kind == LLC_OP_MERGE));
    assign done_frees[sub][1] = llc_mem_wr_done_valid[sub] &&
        ((llc_mem_wr_done[sub].kind == LLC_OP_WRITE) || (llc_mem_wr_done[sub].kind == LLC_OP_MERGE));
  end

  assign done_count = $countones(done_frees);

  slots_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
      (slots_used_q >= 0) && (slots_used_q <= int'(WB_SLOTS)));
  no_alloc_when_full :
  assert property (@(posedge clk) disable iff (!checks_on)
      (slots_used_q == int'(WB_SLOTS)) |-> !wr_arrive && (take_s3 == '0));
  slot_not_reissued :
  assert property (@(posedge clk) disable iff (!checks_on)
      aw_hs |-> !aw_outstanding_q[m_axi_awid[WB_SLOT_W-1:0]]);
  b_for_outstanding_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      b_hs |-> aw_outstanding_q[m_axi_bid[WB_SLOT_W-1:0]]);
  idle_with_no_slots :
  assert property (@(posedge clk) disable iff (!checks_on) mem_idle |-> (slots_used_q == 0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_outstanding_q <= '0;
      slots_used_q <= 0;
    end else begin
      if (b_hs) begin
        aw_outstanding_q[m_axi_bid[WB_SLOT_W-1:0]] <= 1'b0;
      end
      if (aw_hs) begin
        aw_outstanding_q[m_axi_awid[WB_SLOT_W-1:0]] <= 1'b1;
      end
      slots_used_q <= slots_used_q + (wr_arrive ? 1 : 0) + $countones(take_s3) - (b_hs ? 1 : 0) -
          done_count;
    end
  end

  // SLOT LIFE
  // A slot is taken, then either joins its line's memory order and frees on B, or is kept, read once by
  // the data unit and freed at the done of that op.
  logic [WB_SLOTS-1:0] slot_taken_q;
  logic [WB_SLOTS-1:0] slot_joined_q;
  logic [WB_SLOTS-1:0] slot_full_q;
  logic [WB_SLOTS-1:0] slot_read_q;
  logic [WB_SLOTS-1:0] slot_snap_q;
  logic [WB_SLOTS-1:0] slot_writer_q;  // taken by a beat writer
  wb_slot_t            line_slot_q;
  logic                beat_first;
  logic                beat_keep;
  logic                wb_rd_hs;
  logic                wb_wr_hs;

  assign beat_first = wr_arrive;
  assign beat_keep = (ing_hs && ing_mem_wb.llc_keep) || (snp_hs && snp_mem_wb.llc_keep) ||
      (byp_hs && byp_mem_wb.llc_keep);
  assign wb_rd_hs = llc_mem_wb_rd_valid && mem_llc_wb_rd_ready;
  assign wb_wr_hs = llc_mem_wb_wr_valid && mem_llc_wb_wr_ready;

  beat_takes_free_slot :
  assert property (@(posedge clk) disable iff (!checks_on) beat_first |-> !slot_taken_q[mem_ing_wb_slot]);
  offers_distinct :
  assert property (@(posedge clk) disable iff (!checks_on)
      (mem_pipe_wb_free == 2'b11) && (pipe_mem_wb_may_take_s3 == 2'b11) |->
      (mem_pipe_wb_slot[0] != mem_pipe_wb_slot[1]));
  writers_within_limit :
  assert property (@(posedge clk) disable iff (!checks_on)
      $countones(slot_taken_q & slot_writer_q) <= int'(WB_SLOTS) - 2);
  takes_distinct :
  assert property (@(posedge clk) disable iff (!checks_on)
      (take_s3 == 2'b11) |-> (pipe_mem_wb_take_s3[0].slot != pipe_mem_wb_take_s3[1].slot));
  data_unit_read_kept_full :
  assert property (@(posedge clk) disable iff (!checks_on)
      wb_rd_hs |-> slot_taken_q[llc_mem_wb_rd_slot] && !slot_joined_q[llc_mem_wb_rd_slot] &&
      slot_full_q[llc_mem_wb_rd_slot] && !slot_read_q[llc_mem_wb_rd_slot]);
  victim_line_into_taken_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      wb_wr_hs |-> slot_taken_q[llc_mem_wb_wr.slot] && slot_joined_q[llc_mem_wb_wr.slot] &&
      !slot_full_q[llc_mem_wb_wr.slot]);
  aw_of_joined_full_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      aw_hs |-> slot_joined_q[m_axi_awid[WB_SLOT_W-1:0]] && slot_full_q[m_axi_awid[WB_SLOT_W-1:0]]);
  b_of_joined_slot :
  assert property (@(posedge clk) disable iff (!checks_on) b_hs |-> slot_joined_q[m_axi_bid[WB_SLOT_W-1:0]]);
  snapshot_not_early :
  assert property (@(posedge clk) disable iff (!checks_on) !mem_rcfg_wb_snap_busy |-> (slot_snap_q == '0));

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    offer_free :
    assert property (@(posedge clk) disable iff (!checks_on)
        mem_pipe_wb_free[lane] |-> !slot_taken_q[mem_pipe_wb_slot[lane]]);
    offer_not_beat_slot :
    assert property (@(posedge clk) disable iff (!checks_on)
        mem_pipe_wb_free[lane] && beat_first |-> (mem_pipe_wb_slot[lane] != mem_ing_wb_slot));
    take_of_offer :
    assert property (@(posedge clk) disable iff (!checks_on)
        take_s3[lane] |-> mem_pipe_wb_free[lane] && (pipe_mem_wb_take_s3[lane].slot == mem_pipe_wb_slot[lane]));
    take_only_when_may :
    assert property (@(posedge clk) disable iff (!checks_on) take_s3[lane] |-> pipe_mem_wb_may_take_s3[lane]);
    take_or_join :
    assert property (@(posedge clk) disable iff (!checks_on)
        !(take_s3[lane] && pipe_mem_wb_join_valid_s3[lane]));
    join_once :
    assert property (@(posedge clk) disable iff (!checks_on)
        pipe_mem_wb_join_valid_s3[lane] |-> slot_taken_q[pipe_mem_wb_join_s3[lane].slot] &&
        !slot_joined_q[pipe_mem_wb_join_s3[lane].slot] && !slot_read_q[pipe_mem_wb_join_s3[lane].slot]);
    kept_line_whole :
    assert property (@(posedge clk) disable iff (!checks_on)
        mem_trk_wb_kept_valid[lane] |-> slot_taken_q[mem_trk_wb_kept[lane].slot] &&
        !slot_joined_q[mem_trk_wb_kept[lane].slot] && slot_full_q[mem_trk_wb_kept[lane].slot]);
  end

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_done
    rd_done_frees_read_slot :
    assert property (@(posedge clk) disable iff (!checks_on)
        done_frees[sub][0] |-> slot_taken_q[llc_mem_rd_done[sub].slot] &&
        !slot_joined_q[llc_mem_rd_done[sub].slot] && slot_read_q[llc_mem_rd_done[sub].slot]);
    wr_done_frees_read_slot :
    assert property (@(posedge clk) disable iff (!checks_on)
        done_frees[sub][1] |-> slot_taken_q[llc_mem_wr_done[sub].slot] &&
        !slot_joined_q[llc_mem_wr_done[sub].slot] && slot_read_q[llc_mem_wr_done[sub].slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_taken_q  <= '0;
      slot_joined_q <= '0;
      slot_full_q   <= '0;
      slot_read_q   <= '0;
      slot_snap_q   <= '0;
      slot_writer_q <= '0;
    end else begin
      if (rcfg_mem_wb_snap) begin
        slot_snap_q <= slot_joined_q;
      end
      if (b_hs) begin
        slot_taken_q[m_axi_bid[WB_SLOT_W-1:0]]  <= 1'b0;
        slot_joined_q[m_axi_bid[WB_SLOT_W-1:0]] <= 1'b0;
        slot_full_q[m_axi_bid[WB_SLOT_W-1:0]]   <= 1'b0;
        slot_snap_q[m_axi_bid[WB_SLOT_W-1:0]]   <= 1'b0;
      end
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        if (done_frees[sub][0]) begin
          slot_taken_q[llc_mem_rd_done[sub].slot] <= 1'b0;
          slot_full_q[llc_mem_rd_done[sub].slot]  <= 1'b0;
          slot_read_q[llc_mem_rd_done[sub].slot]  <= 1'b0;
        end
        if (done_frees[sub][1]) begin
          slot_taken_q[llc_mem_wr_done[sub].slot] <= 1'b0;
          slot_full_q[llc_mem_wr_done[sub].slot]  <= 1'b0;
          slot_read_q[llc_mem_wr_done[sub].slot]  <= 1'b0;
        end
      end
      if (beat_first) begin
        slot_writer_q[mem_ing_wb_slot] <= 1'b1;
        slot_taken_q[mem_ing_wb_slot]  <= 1'b1;
        slot_joined_q[mem_ing_wb_slot] <= !beat_keep;
      end
      if ((ing_hs && ing_open_q) || (snp_hs && snp_open_q) || (byp_hs && byp_open_q)) begin
        slot_full_q[line_slot_q] <= 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (take_s3[lane]) begin
          slot_writer_q[pipe_mem_wb_take_s3[lane].slot] <= 1'b0;
          slot_taken_q[pipe_mem_wb_take_s3[lane].slot]  <= 1'b1;
          slot_joined_q[pipe_mem_wb_take_s3[lane].slot] <= 1'b1;
        end
        if (pipe_mem_wb_join_valid_s3[lane]) begin
          slot_joined_q[pipe_mem_wb_join_s3[lane].slot] <= 1'b1;
        end
      end
      if (wb_wr_hs) begin
        slot_full_q[llc_mem_wb_wr.slot] <= 1'b1;
      end
      if (wb_rd_hs) begin
        slot_read_q[llc_mem_wb_rd_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_first) begin
      line_slot_q <= mem_ing_wb_slot;
    end
  end

  // BYPASS WRITER
  // One writer at a time owns the port between its two beats. Beats are staged for a cycle, so the
  // tracker hears of a piece two cycles after its beat 1.
  logic     [1:0] byp_done_due_q;
  trk_idx_t [1:0] byp_done_entry_q;

  byp_last_on_beat_one :
  assert property (@(posedge clk) disable iff (!checks_on) byp_hs |-> (byp_mem_wb.last == byp_open_q));
  byp_line_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_hs && !byp_open_q |=> !byp_mem_wb_valid ||
      ((byp_mem_wb.line == $past(
      byp_mem_wb.line
  )) && (byp_mem_wb.entry == $past(
      byp_mem_wb.entry
  ))));
  one_writer_open :
  assert property (@(posedge clk) disable iff (!checks_on) $countones(
      {ing_open_q, snp_open_q, byp_open_q}
  ) <= 1);
  byp_done_after_beat_one :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_trk_byp_wr_done_valid == byp_done_due_q[1]);
  byp_done_entry :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_trk_byp_wr_done_valid |-> (mem_trk_byp_wr_done_entry == byp_done_entry_q[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_done_due_q <= '0;
    end else begin
      byp_done_due_q <= {byp_done_due_q[0], byp_hs && byp_open_q};
    end
  end

  always_ff @(posedge clk) begin
    byp_done_entry_q <= {byp_done_entry_q[0], byp_mem_wb.entry};
  end

  // W STROBES AND B BY SOURCE
  // W lines follow AW order, so the source of each line is queued at AW. B reaches the bypass unit
  // through the B FIFO and a register, two cycles after its handshake.
  localparam int unsigned W_SRC_DEPTH = 16;

  logic           [        W_SRC_DEPTH-1:0] w_src_byp_q;
  logic           [$clog2(W_SRC_DEPTH)-1:0] w_src_wr_q;
  logic           [$clog2(W_SRC_DEPTH)-1:0] w_src_rd_q;
  logic           [           WB_SLOTS-1:0] slot_byp_q;
  byp_piece_idx_t                           slot_piece_q [WB_SLOTS];
  logic           [                    1:0] b_byp_due_q;
  byp_bresp_t     [         AXI_RESP_W-1:0] b_byp_want_q;

  coherent_w_strobes :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_axi_wvalid && (aw_count_q > w_line_count_q) && !w_src_byp_q[w_src_rd_q] |-> (m_axi_wstrb == '1));
  byp_b_follows_b :
  assert property (@(posedge clk) disable iff (!checks_on) b_byp_due_q[1] |-> mem_byp_b_valid);
  byp_b_payload :
  assert property (@(posedge clk) disable iff (!checks_on)
      b_byp_due_q[1] |-> (mem_byp_b == b_byp_want_q[1]));

  // A kept bypass slot's B follows the done of the data op on it, with the done's error flag.
  logic [WB_SLOTS-1:0] slot_byp_kept_q;
  byp_piece_idx_t slot_kept_piece_q[WB_SLOTS];
  logic [BYP_PIECES-1:0] kept_b_due_q;
  logic [BYP_PIECES-1:0] kept_b_err_q;

  byp_b_of_done :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_byp_b_valid && !b_byp_due_q[1] |-> kept_b_due_q[mem_byp_b.piece] &&
      (mem_byp_b.err == kept_b_err_q[mem_byp_b.piece]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_byp_kept_q <= '0;
      kept_b_due_q <= '0;
      kept_b_err_q <= '0;
    end else begin
      if (mem_byp_b_valid && !b_byp_due_q[1]) begin
        kept_b_due_q[mem_byp_b.piece] <= 1'b0;
      end
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        if (done_frees[sub][0] && slot_byp_kept_q[llc_mem_rd_done[sub].slot]) begin
          kept_b_due_q[slot_kept_piece_q[llc_mem_rd_done[sub].slot]] <= 1'b1;
          kept_b_err_q[slot_kept_piece_q[llc_mem_rd_done[sub].slot]] <= llc_mem_rd_done[sub].err;
        end
        if (done_frees[sub][1] && slot_byp_kept_q[llc_mem_wr_done[sub].slot]) begin
          kept_b_due_q[slot_kept_piece_q[llc_mem_wr_done[sub].slot]] <= 1'b1;
          kept_b_err_q[slot_kept_piece_q[llc_mem_wr_done[sub].slot]] <= llc_mem_wr_done[sub].err;
        end
      end
      if (beat_first) begin
        slot_byp_kept_q[mem_ing_wb_slot] <= byp_hs && byp_mem_wb.llc_keep;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (take_s3[lane]) begin
          slot_byp_kept_q[pipe_mem_wb_take_s3[lane].slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_first) begin
      slot_kept_piece_q[mem_ing_wb_slot] <= byp_mem_wb.piece;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_src_wr_q  <= '0;
      w_src_rd_q  <= '0;
      b_byp_due_q <= '0;
    end else begin
      if (aw_hs) begin
        w_src_wr_q <= w_src_wr_q + 1'b1;
      end
      if (w_hs && m_axi_wlast) begin
        w_src_rd_q <= w_src_rd_q + 1'b1;
      end
      b_byp_due_q <= {b_byp_due_q[0], b_hs && slot_byp_q[m_axi_bid[WB_SLOT_W-1:0]]};
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      w_src_byp_q[w_src_wr_q] <= aw_rec_found && rec_byp_q[aw_rec];
      slot_byp_q[m_axi_awid[WB_SLOT_W-1:0]] <= aw_rec_found && rec_byp_q[aw_rec];
      slot_piece_q[m_axi_awid[WB_SLOT_W-1:0]] <= rec_piece_q[aw_rec];
    end
    b_byp_want_q[1] <= b_byp_want_q[0];
    b_byp_want_q[0] <= '{
        piece: slot_piece_q[m_axi_bid[WB_SLOT_W-1:0]],
        err: (m_axi_bresp != AXI_RESP_OKAY)
    };
  end

  // BYPASS READ BEATS
  // R beats of a bypass read reach the bypass unit in R order through the R FIFO and a register. A
  // coherent beat ahead of them may wait for a line-data port, so the delay is not fixed.
  localparam int unsigned R_SEEN_DEPTH = 4;
  localparam int unsigned R_SEEN_PTR_W = $clog2(R_SEEN_DEPTH);

  typedef struct packed {
    byp_piece_idx_t piece;
    logic           beat;
  } r_seen_t;

  trk_vec_t                          rd_byp_q;
  byp_piece_idx_t                    rd_piece_q     [TRK_ENTRIES];
  r_seen_t        [R_SEEN_DEPTH-1:0] r_seen_q;
  logic           [R_SEEN_PTR_W-1:0] r_seen_wr_q;
  logic           [R_SEEN_PTR_W-1:0] r_seen_rd_q;
  logic           [  R_SEEN_PTR_W:0] r_seen_count_q;
  logic                              r_seen_push;

  assign r_seen_push = r_hs && rd_byp_q[r_entry];

  // A bypass line from the slice leaves as two beats in the two cycles after its handshake.
  logic           slice_due0_q;
  logic           slice_due1_q;
  logic           slice_beat_due;
  byp_piece_idx_t slice_piece_q;
  logic           slice_err_q;
  logic           ldb_hs;
  logic           ldb_slice_hs;

  assign ldb_hs = llc_mem_ldb_valid && mem_llc_ldb_ready;
  assign ldb_slice_hs = ldb_hs && rd_slice_q[llc_mem_ldb.entry] && rd_pending_q[llc_mem_ldb.entry];
  assign slice_beat_due = slice_due0_q || slice_due1_q;

  slice_line_beats :
  assert property (@(posedge clk) disable iff (!checks_on)
      slice_beat_due |-> mem_byp_r_valid && (mem_byp_r.piece == slice_piece_q) &&
      (mem_byp_r.beat == slice_due1_q) && (mem_byp_r.err == slice_err_q));
  slice_read_done :
  assert property (@(posedge clk) disable iff (!checks_on)
      ldb_slice_hs |=> mem_trk_rd_done_valid && (mem_trk_rd_done.entry == $past(llc_mem_ldb.entry)) &&
      (mem_trk_rd_done.err == $past(llc_mem_ldb.err)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_due0_q <= 1'b0;
      slice_due1_q <= 1'b0;
    end else begin
      slice_due0_q <= ldb_slice_hs;
      slice_due1_q <= slice_due0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ldb_slice_hs) begin
      slice_piece_q <= rd_piece_q[llc_mem_ldb.entry];
      slice_err_q   <= llc_mem_ldb.err;
    end
  end

  byp_r_after_r :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_byp_r_valid && !slice_beat_due |-> (r_seen_count_q != '0));
  byp_r_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_byp_r_valid && !slice_beat_due |-> (mem_byp_r.piece == r_seen_q[r_seen_rd_q].piece) &&
      (mem_byp_r.beat == r_seen_q[r_seen_rd_q].beat));
  byp_r_not_held :
  assert property (@(posedge clk) disable iff (!checks_on) r_seen_count_q < (R_SEEN_PTR_W + 1)'(R_SEEN_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_seen_wr_q <= '0;
      r_seen_rd_q <= '0;
      r_seen_count_q <= '0;
    end else begin
      if (r_seen_push) begin
        r_seen_wr_q <= r_seen_wr_q + 1'b1;
      end
      if (mem_byp_r_valid && !slice_beat_due) begin
        r_seen_rd_q <= r_seen_rd_q + 1'b1;
      end
      r_seen_count_q <= r_seen_count_q + (R_SEEN_PTR_W + 1)'(r_seen_push) -
          (R_SEEN_PTR_W + 1)'(mem_byp_r_valid && !slice_beat_due);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_arrive) begin
      rd_byp_q[pipe_mem_rd_s3.entry]   <= pipe_mem_rd_s3.byp;
      rd_piece_q[pipe_mem_rd_s3.entry] <= pipe_mem_rd_s3.piece;
    end
    if (trk_arrive) begin
      rd_byp_q[trk_mem_rd.entry]   <= trk_mem_rd.byp;
      rd_piece_q[trk_mem_rd.entry] <= trk_mem_rd.piece;
    end
    if (r_seen_push) begin
      r_seen_q[r_seen_wr_q] <= '{piece: rd_piece_q[r_entry], beat: m_axi_rlast};
    end
  end

  // FILL TAP
  // Every coherent R beat passes the data unit once, and no bypass beat does.
  int r_coherent_q;

  tap_coherent_only :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_llc_r_valid |-> !rd_byp_q[mem_llc_r.entry]);
  tap_no_beat_lost :
  assert property (@(posedge clk) disable iff (!checks_on) (r_coherent_q >= 0) && (!mem_idle || (r_coherent_q == 0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_coherent_q <= 0;
    end else begin
      r_coherent_q <= r_coherent_q + ((r_hs && !rd_byp_q[r_entry]) ? 1 : 0) -
          ((mem_llc_r_valid && llc_mem_r_ready) ? 1 : 0);
    end
  end

  // COVERAGE
  cover_direct_read :
  cover property (@(posedge clk) disable iff (!checks_on)
      s3_arrive && !m_axi_arvalid ##1 m_axi_arvalid);
  logic s3_behind_write;

  always_comb begin
    s3_behind_write = 1'b0;
    for (int unsigned i = 0; i < RECORDS; i++) begin
      if (rec_valid_q[i] && (rec_line_q[i] == pipe_mem_rd_s3.line)) begin
        s3_behind_write = 1'b1;
      end
    end
  end

  cover_s3_read_behind_write :
  cover property (@(posedge clk) disable iff (!checks_on) s3_arrive && s3_behind_write);
  cover_w_before_aw :
  cover property (@(posedge clk) disable iff (!checks_on) w_line_count_q > aw_count_q);
  cover_join_beside_arrival :
  cover property (@(posedge clk) disable iff (!checks_on) join_valid[0] && (join_valid[2:1] != '0));
  cover_both_lanes_join :
  cover property (@(posedge clk) disable iff (!checks_on) join_valid[2:1] == 2'b11);
  cover_slice_read_beside_w :
  cover property (@(posedge clk) disable iff (!checks_on) wb_rd_hs && m_axi_wvalid);
  cover_snapshot_drains :
  cover property (@(posedge clk) disable iff (!checks_on) mem_rcfg_wb_snap_busy ##1 !mem_rcfg_wb_snap_busy);
  cover_slice_line_refused :
  cover property (@(posedge clk) disable iff (!checks_on) llc_mem_ldb_valid && !mem_llc_ldb_ready);

  /* verilator lint_on SYNCASYNCNET */

endmodule
