// Non-coherent bypass unit behind the AXI4 slave port.
module rwz_byp
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic swp_byp_init_done,

    // AXI4 SLAVE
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

    // WINDOWS AND RECONFIGURATION
    input  win_t        [NUM_WINDOWS-1:0] dec_byp_win,
    input  page_range_t [            1:0] rcfg_byp_hold,
    output logic        [NUM_WINDOWS-1:0] byp_rcfg_win_busy,

    // BANKS
    output logic         [NUM_BANKS-1:0] byp_ing_piece_valid,
    output byp_piece_t   [NUM_BANKS-1:0] byp_ing_piece,
    input  logic         [NUM_BANKS-1:0] ing_byp_piece_ready,
    input  logic         [NUM_BANKS-1:0] trk_byp_wr_go_valid,
    input  byp_go_t      [NUM_BANKS-1:0] trk_byp_wr_go,
    output logic         [NUM_BANKS-1:0] byp_mem_wb_valid,
    output byp_wb_beat_t [NUM_BANKS-1:0] byp_mem_wb,
    input  logic         [NUM_BANKS-1:0] mem_byp_wb_ready,
    input  logic         [NUM_BANKS-1:0] mem_byp_b_valid,
    input  byp_bresp_t   [NUM_BANKS-1:0] mem_byp_b,
    input  logic         [NUM_BANKS-1:0] mem_byp_r_valid,
    input  byp_rbeat_t   [NUM_BANKS-1:0] mem_byp_r,

    // ERRORS
    output logic       byp_err_valid,
    output err_event_t byp_err
);

  // DECODE
  logic aw_dec_valid;
  byp_burst_t aw_dec;
  logic aw_dec_busy;
  logic ar_dec_valid;
  byp_burst_t ar_dec;
  logic ar_dec_busy;
  logic wr_room;
  logic rd_room;
  logic aw_take;
  logic ar_take;
  logic aw_err_want;
  logic ar_err_want;
  logic err_prio_ar_q;

  rwz_byp_decode u_aw_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (swp_byp_init_done),
      .a_id         (byp_awid),
      .a_addr       (byp_awaddr),
      .a_len        (byp_awlen),
      .a_size       (byp_awsize),
      .a_burst      (byp_awburst),
      .a_valid      (byp_awvalid),
      .a_ready      (byp_awready),
      .dec_byp_win  (dec_byp_win),
      .rcfg_byp_hold(rcfg_byp_hold),
      .dec_valid    (aw_dec_valid),
      .dec_burst    (aw_dec),
      .dec_ready    (aw_take),
      .dec_busy     (aw_dec_busy)
  );

  rwz_byp_decode u_ar_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (swp_byp_init_done),
      .a_id         (byp_arid),
      .a_addr       (byp_araddr),
      .a_len        (byp_arlen),
      .a_size       (byp_arsize),
      .a_burst      (byp_arburst),
      .a_valid      (byp_arvalid),
      .a_ready      (byp_arready),
      .dec_byp_win  (dec_byp_win),
      .rcfg_byp_hold(rcfg_byp_hold),
      .dec_valid    (ar_dec_valid),
      .dec_burst    (ar_dec),
      .dec_ready    (ar_take),
      .dec_busy     (ar_dec_busy)
  );

  // ERROR PORT
  // One decode error is logged per cycle. When both channels have one, they take turns.
  assign aw_err_want = aw_dec_valid && wr_room && !aw_dec.ok;
  assign ar_err_want = ar_dec_valid && rd_room && !ar_dec.ok;
  assign aw_take = aw_dec_valid && wr_room && (aw_dec.ok || !ar_err_want || !err_prio_ar_q);
  assign ar_take = ar_dec_valid && rd_room && (ar_dec.ok || !aw_err_want || err_prio_ar_q);

  logic err_valid_q;
  err_event_t err_q;
  line_addr_t err_line;

  assign err_line = (aw_take && !aw_dec.ok) ? aw_dec.addr[AXI_ADDR_W-1:LINE_OFFSET_W] :
      ar_dec.addr[AXI_ADDR_W-1:LINE_OFFSET_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q   <= 1'b0;
      err_prio_ar_q <= 1'b0;
    end else begin
      err_valid_q <= (aw_take && !aw_dec.ok) || (ar_take && !ar_dec.ok);
      if (aw_err_want && ar_err_want) begin
        err_prio_ar_q <= !err_prio_ar_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((aw_take && !aw_dec.ok) || (ar_take && !ar_dec.ok)) begin
      err_q <= '{
          cls: ERR_BYPASS_DECODE,
          count: ERR_COUNT_W'(1),
          bank: err_line[BANK_W-1:0],
          line: err_line,
          core: '0,
          way: '0,
          syndrome: '0
      };
    end
  end

  assign byp_err_valid = err_valid_q;
  assign byp_err = err_q;

  // WRITE AND READ SIDES
  logic [NUM_BANKS-1:0] wr_piece_valid;
  byp_piece_t [NUM_BANKS-1:0] wr_piece;
  logic [NUM_BANKS-1:0] wr_piece_ready;
  logic [NUM_BANKS-1:0] rd_piece_valid;
  byp_piece_t [NUM_BANKS-1:0] rd_piece;
  logic [NUM_BANKS-1:0] rd_piece_ready;
  logic [NUM_WINDOWS-1:0] wr_win_busy;
  logic [NUM_WINDOWS-1:0] rd_win_busy;

  rwz_byp_wr u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .open               (swp_byp_init_done),
      .burst_push         (aw_take),
      .burst_in           (aw_dec),
      .burst_room         (wr_room),
      .byp_wdata          (byp_wdata),
      .byp_wstrb          (byp_wstrb),
      .byp_wlast          (byp_wlast),
      .byp_wvalid         (byp_wvalid),
      .byp_wready         (byp_wready),
      .byp_bid            (byp_bid),
      .byp_bresp          (byp_bresp),
      .byp_bvalid         (byp_bvalid),
      .byp_bready         (byp_bready),
      .wr_piece_valid     (wr_piece_valid),
      .wr_piece           (wr_piece),
      .wr_piece_ready     (wr_piece_ready),
      .trk_byp_wr_go_valid(trk_byp_wr_go_valid),
      .trk_byp_wr_go      (trk_byp_wr_go),
      .byp_mem_wb_valid   (byp_mem_wb_valid),
      .byp_mem_wb         (byp_mem_wb),
      .mem_byp_wb_ready   (mem_byp_wb_ready),
      .mem_byp_b_valid    (mem_byp_b_valid),
      .mem_byp_b          (mem_byp_b),
      .wr_win_busy        (wr_win_busy)
  );

  rwz_byp_rd u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .burst_push     (ar_take),
      .burst_in       (ar_dec),
      .burst_room     (rd_room),
      .byp_rid        (byp_rid),
      .byp_rdata      (byp_rdata),
      .byp_rresp      (byp_rresp),
      .byp_rlast      (byp_rlast),
      .byp_rvalid     (byp_rvalid),
      .byp_rready     (byp_rready),
      .rd_piece_valid (rd_piece_valid),
      .rd_piece       (rd_piece),
      .rd_piece_ready (rd_piece_ready),
      .mem_byp_r_valid(mem_byp_r_valid),
      .mem_byp_r      (mem_byp_r),
      .rd_win_busy    (rd_win_busy)
  );

  // PIECES TO THE BANK ARBITERS
  // Read and write pieces of a bank take turns into a registered output queue.
  logic [NUM_BANKS-1:0] piece_push_ready;
  logic [NUM_BANKS-1:0] piece_turn_rd_q;
  logic [NUM_BANKS-1:0] pick_rd;
  logic [NUM_BANKS-1:0][PIECE_OUT_CNT_W-1:0] piece_count;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign pick_rd[b] = rd_piece_valid[b] && (!wr_piece_valid[b] || piece_turn_rd_q[b]);
    assign rd_piece_ready[b] = piece_push_ready[b] && pick_rd[b];
    assign wr_piece_ready[b] = piece_push_ready[b] && !pick_rd[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        piece_turn_rd_q[b] <= 1'b0;
      end else if (piece_push_ready[b] && (rd_piece_valid[b] || wr_piece_valid[b])) begin
        piece_turn_rd_q[b] <= !pick_rd[b];
      end
    end

    rwz_fifo #(
        .WIDTH($bits(byp_piece_t)),
        .DEPTH(PIECE_OUT_DEPTH)
    ) u_piece_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rd_piece_valid[b] || wr_piece_valid[b]),
        .push_ready(piece_push_ready[b]),
        .push_data (pick_rd[b] ? rd_piece[b] : wr_piece[b]),
        .pop_valid (byp_ing_piece_valid[b]),
        .pop_ready (ing_byp_piece_ready[b]),
        .pop_data  (byp_ing_piece[b]),
        .count     (piece_count[b])
    );
  end

  // STATUS
  logic [NUM_WINDOWS-1:0] win_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_busy_q <= '0;
    end else begin
      win_busy_q <= wr_win_busy | rd_win_busy;
    end
  end

  assign byp_rcfg_win_busy = win_busy_q;

endmodule
