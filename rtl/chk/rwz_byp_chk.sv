// Assertions on the bypass unit.
module rwz_byp_chk
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic swp_byp_init_done,

    // AXI4 SLAVE
    input logic [   BYP_ID_W-1:0] byp_awid,
    input logic [ AXI_ADDR_W-1:0] byp_awaddr,
    input logic [  AXI_LEN_W-1:0] byp_awlen,
    input logic [ AXI_SIZE_W-1:0] byp_awsize,
    input logic [AXI_BURST_W-1:0] byp_awburst,
    input logic                   byp_awvalid,
    input logic                   byp_awready,
    input logic [ AXI_DATA_W-1:0] byp_wdata,
    input logic [ AXI_STRB_W-1:0] byp_wstrb,
    input logic                   byp_wlast,
    input logic                   byp_wvalid,
    input logic                   byp_wready,
    input logic [   BYP_ID_W-1:0] byp_bid,
    input logic [ AXI_RESP_W-1:0] byp_bresp,
    input logic                   byp_bvalid,
    input logic                   byp_bready,
    input logic [   BYP_ID_W-1:0] byp_arid,
    input logic [ AXI_ADDR_W-1:0] byp_araddr,
    input logic [  AXI_LEN_W-1:0] byp_arlen,
    input logic [ AXI_SIZE_W-1:0] byp_arsize,
    input logic [AXI_BURST_W-1:0] byp_arburst,
    input logic                   byp_arvalid,
    input logic                   byp_arready,
    input logic [   BYP_ID_W-1:0] byp_rid,
    input logic [ AXI_DATA_W-1:0] byp_rdata,
    input logic [ AXI_RESP_W-1:0] byp_rresp,
    input logic                   byp_rlast,
    input logic                   byp_rvalid,
    input logic                   byp_rready,

    // BANKS
    input logic         [NUM_BANKS-1:0] byp_ing_piece_valid,
    input byp_piece_t   [NUM_BANKS-1:0] byp_ing_piece,
    input logic         [NUM_BANKS-1:0] ing_byp_piece_ready,
    input logic         [NUM_BANKS-1:0] trk_byp_wr_go_valid,
    input byp_go_t      [NUM_BANKS-1:0] trk_byp_wr_go,
    input logic         [NUM_BANKS-1:0] byp_mem_wb_valid,
    input byp_wb_beat_t [NUM_BANKS-1:0] byp_mem_wb,
    input logic         [NUM_BANKS-1:0] mem_byp_wb_ready,

    // ERRORS
    input logic       byp_err_valid,
    input err_event_t byp_err,

    // internal
    input logic                                       wr_idle,
    input logic                                       rd_idle,
    input logic                                       aw_dec_busy,
    input logic                                       ar_dec_busy,
    input logic                                       err_valid_q,
    input logic [NUM_BANKS-1:0][PIECE_OUT_CNT_W-1:0] piece_count
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic [BYP_ID_W-1:0]  id;
    logic [AXI_LEN_W-1:0] len;
  } burst_rec_t;

  // data checked by the model
  logic unused_data;

  assign unused_data = ^{byp_wdata, byp_wstrb, byp_rdata, byp_bresp, byp_rresp, byp_err};

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;

  assign aw_hs = byp_awvalid && byp_awready;
  assign w_hs  = byp_wvalid && byp_wready;
  assign b_hs  = byp_bvalid && byp_bready;
  assign ar_hs = byp_arvalid && byp_arready;
  assign r_hs  = byp_rvalid && byp_rready;

  // IDLE
  // idle flag for the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic byp_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_idle <= 1'b1;
    end else begin
      byp_idle <= wr_idle && rd_idle && !aw_dec_busy && !ar_dec_busy && !err_valid_q &&
          (piece_count == '0);
    end
  end

  // Assertions are disabled by the asynchronous reset, which the linter reports as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // VALID HELD, PAYLOAD STABLE
  aw_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_awvalid && !byp_awready |=> byp_awvalid &&
      $stable(
      {byp_awid, byp_awaddr, byp_awlen, byp_awsize, byp_awburst}
  ));
  w_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_wvalid && !byp_wready |=> byp_wvalid && $stable(
      {byp_wdata, byp_wstrb, byp_wlast}
  ));
  ar_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_arvalid && !byp_arready |=> byp_arvalid &&
      $stable(
      {byp_arid, byp_araddr, byp_arlen, byp_arsize, byp_arburst}
  ));
  b_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_bvalid && !byp_bready |=> byp_bvalid && $stable(
      {byp_bid, byp_bresp}
  ));
  r_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_rvalid && !byp_rready |=> byp_rvalid && $stable(
      {byp_rid, byp_rdata, byp_rresp, byp_rlast}
  ));

  // NOTHING TAKEN BEFORE INIT
  closed_in_init :
  assert property (@(posedge clk) disable iff (!checks_on)
      !swp_byp_init_done |-> !byp_awready && !byp_wready && !byp_arready);

  // WRITE BURSTS IN AW ORDER
  // W beats are counted against the oldest burst whose beats are not all in, B against the oldest
  // burst not yet answered.
  burst_rec_t aw_q[QUEUE_DEPTH];
  logic [QUEUE_W:0] aw_wr_q;
  logic [QUEUE_W:0] w_burst_q;
  logic [QUEUE_W:0] b_burst_q;
  logic [7:0] w_beat_q;

  w_after_aw :
  assert property (@(posedge clk) disable iff (!checks_on) w_hs |-> (w_burst_q != aw_wr_q));
  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!checks_on)
      w_hs |-> (byp_wlast == (w_beat_q == aw_q[w_burst_q[QUEUE_W-1:0]].len)));
  b_after_w :
  assert property (@(posedge clk) disable iff (!checks_on) byp_bvalid |-> (b_burst_q != w_burst_q));
  b_in_aw_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_bvalid |-> (byp_bid == aw_q[b_burst_q[QUEUE_W-1:0]].id));
  aw_queue_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
      (aw_wr_q - b_burst_q) <= (QUEUE_W + 1)'(QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_q   <= '0;
      w_burst_q <= '0;
      b_burst_q <= '0;
      w_beat_q  <= '0;
    end else begin
      if (aw_hs) begin
        aw_wr_q <= aw_wr_q + 1'b1;
      end
      if (w_hs) begin
        if (w_beat_q == aw_q[w_burst_q[QUEUE_W-1:0]].len) begin
          w_beat_q  <= '0;
          w_burst_q <= w_burst_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 8'd1;
        end
      end
      if (b_hs) begin
        b_burst_q <= b_burst_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      aw_q[aw_wr_q[QUEUE_W-1:0]] <= '{id: byp_awid, len: byp_awlen};
    end
  end

  // READ BURSTS IN AR ORDER
  burst_rec_t ar_q[QUEUE_DEPTH];
  logic [QUEUE_W:0] ar_wr_q;
  logic [QUEUE_W:0] r_burst_q;
  logic [7:0] r_beat_q;

  r_after_ar :
  assert property (@(posedge clk) disable iff (!checks_on) byp_rvalid |-> (r_burst_q != ar_wr_q));
  r_in_ar_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_rvalid |-> (byp_rid == ar_q[r_burst_q[QUEUE_W-1:0]].id));
  rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_rvalid |-> (byp_rlast == (r_beat_q == ar_q[r_burst_q[QUEUE_W-1:0]].len)));
  ar_queue_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
      (ar_wr_q - r_burst_q) <= (QUEUE_W + 1)'(QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wr_q   <= '0;
      r_burst_q <= '0;
      r_beat_q  <= '0;
    end else begin
      if (ar_hs) begin
        ar_wr_q <= ar_wr_q + 1'b1;
      end
      if (r_hs) begin
        if (byp_rlast) begin
          r_beat_q  <= '0;
          r_burst_q <= r_burst_q + 1'b1;
        end else begin
          r_beat_q <= r_beat_q + 8'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_hs) begin
      ar_q[ar_wr_q[QUEUE_W-1:0]] <= '{id: byp_arid, len: byp_arlen};
    end
  end

  // PIECE PORTS
  // A write piece sends its two beats only after its go, beat 0 first and back to back with beat 1.
  logic [NUM_BANKS-1:0][BYP_PIECES-1:0] go_q;
  logic [NUM_BANKS-1:0] beat_open_q;
  byp_piece_idx_t [NUM_BANKS-1:0] beat_piece_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic piece_hs;
    logic wb_hs;

    assign piece_hs = byp_ing_piece_valid[b] && ing_byp_piece_ready[b];
    assign wb_hs = byp_mem_wb_valid[b] && mem_byp_wb_ready[b];

    piece_held :
    assert property (@(posedge clk) disable iff (!checks_on)
        byp_ing_piece_valid[b] && !ing_byp_piece_ready[b] |=> byp_ing_piece_valid[b] &&
        $stable(
        byp_ing_piece[b]
    ));
    piece_in_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        byp_ing_piece_valid[b] |-> (byp_ing_piece[b].line[BANK_W-1:0] == BANK_W'(b)));
    wb_held :
    assert property (@(posedge clk) disable iff (!checks_on)
        byp_mem_wb_valid[b] && !mem_byp_wb_ready[b] |=> byp_mem_wb_valid[b] && $stable(
        byp_mem_wb[b]
    ));
    wb_after_go :
    assert property (@(posedge clk) disable iff (!checks_on)
        byp_mem_wb_valid[b] |-> go_q[b][byp_mem_wb[b].piece]);
    wb_beat_order :
    assert property (@(posedge clk) disable iff (!checks_on)
        byp_mem_wb_valid[b] |-> (byp_mem_wb[b].last == beat_open_q[b]) &&
        (!beat_open_q[b] || (byp_mem_wb[b].piece == beat_piece_q[b])));
    go_for_idle_piece :
    assert property (@(posedge clk) disable iff (!checks_on)
        trk_byp_wr_go_valid[b] |-> !go_q[b][trk_byp_wr_go[b].piece]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        go_q[b] <= '0;
        beat_open_q[b] <= 1'b0;
      end else begin
        if (wb_hs && byp_mem_wb[b].last) begin
          go_q[b][byp_mem_wb[b].piece] <= 1'b0;
        end
        if (trk_byp_wr_go_valid[b]) begin
          go_q[b][trk_byp_wr_go[b].piece] <= 1'b1;
        end
        if (wb_hs) begin
          beat_open_q[b] <= !byp_mem_wb[b].last;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (wb_hs) begin
        beat_piece_q[b] <= byp_mem_wb[b].piece;
      end
    end

    // handshake named for the testbench
    logic unused_piece_hs;

    assign unused_piece_hs = piece_hs;
  end

  // ERROR EVENTS
  err_class :
  assert property (@(posedge clk) disable iff (!checks_on)
      byp_err_valid |-> (byp_err.cls == ERR_BYPASS_DECODE) && (byp_err.count == ERR_COUNT_W'(1)));

  /* verilator lint_on SYNCASYNCNET */

endmodule
