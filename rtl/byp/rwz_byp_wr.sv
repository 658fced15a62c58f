// Write side of the bypass unit.
module rwz_byp_wr
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open,   // init walk done

    // DECODED BURSTS
    input  logic       burst_push,
    input  byp_burst_t burst_in,
    output logic       burst_room,

    // AXI4 WRITE DATA AND RESPONSE
    input  logic [AXI_DATA_W-1:0] byp_wdata,
    input  logic [AXI_STRB_W-1:0] byp_wstrb,
    input  logic                  byp_wlast,
    input  logic                  byp_wvalid,
    output logic                  byp_wready,
    output logic [  BYP_ID_W-1:0] byp_bid,
    output logic [AXI_RESP_W-1:0] byp_bresp,
    output logic                  byp_bvalid,
    input  logic                  byp_bready,

    // PIECES TO THE BANKS
    output logic         [NUM_BANKS-1:0] wr_piece_valid,
    output byp_piece_t   [NUM_BANKS-1:0] wr_piece,
    input  logic         [NUM_BANKS-1:0] wr_piece_ready,
    input  logic         [NUM_BANKS-1:0] trk_byp_wr_go_valid,
    input  byp_go_t      [NUM_BANKS-1:0] trk_byp_wr_go,
    output logic         [NUM_BANKS-1:0] byp_mem_wb_valid,
    output byp_wb_beat_t [NUM_BANKS-1:0] byp_mem_wb,
    input  logic         [NUM_BANKS-1:0] mem_byp_wb_ready,
    input  logic         [NUM_BANKS-1:0] mem_byp_b_valid,
    input  byp_bresp_t   [NUM_BANKS-1:0] mem_byp_b,

    // STATUS
    output logic [NUM_WINDOWS-1:0] wr_win_busy
);

  localparam int unsigned RAM_DEPTH = NUM_BANKS * BYP_PIECES * BEATS_PER_LINE;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_W = AXI_STRB_W + BEAT_W;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ISSUE_CNT_W = $clog2(BYP_PIECES + 1);

  typedef logic [BYP_PIECES-1:0] piece_vec_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef struct packed {
    byp_piece_idx_t piece;
    line_addr_t     line;
  } issue_t;

  function automatic beat_t strobe_bits(input strb_t strb);
    for (int i = 0; i < AXI_STRB_W; i++) begin
      strobe_bits[i*8+:8] = {8{strb[i]}};
    end
  endfunction

  // BURST RING
  logic [BYP_BURSTS-1:0] ring_valid_q;
  logic [BYP_BURSTS-1:0] ring_walked_q;  // every W beat taken
  logic [BYP_BURSTS-1:0] ring_err_q;  // memory error seen
  byp_burst_t ring_q[BYP_BURSTS];
  byp_burst_idx_t alloc_ptr_q;
  byp_burst_idx_t walk_ptr_q;
  byp_burst_idx_t resp_ptr_q;

  // PIECE SLOTS, per bank
  piece_vec_t [NUM_BANKS-1:0] slot_valid_q;  // held from first W to B
  piece_vec_t [NUM_BANKS-1:0] slot_go_q;  // write granted by tracker
  piece_vec_t [NUM_BANKS-1:0] slot_sent_q;  // beats sent to memory
  logic [NUM_BANKS-1:0][BYP_PIECES-1:0][BEATS_PER_LINE-1:0] slot_touched_q;  // a beat has strobes
  line_addr_t slot_line_q[NUM_BANKS][BYP_PIECES];
  byp_burst_idx_t slot_tag_q[NUM_BANKS][BYP_PIECES];
  trk_idx_t slot_entry_q[NUM_BANKS][BYP_PIECES];
  logic slot_keep_q[NUM_BANKS][BYP_PIECES];  // the piece hit, its data goes into the slice

  // W WALK
  logic walk_load;
  logic walk_active;
  logic [AXI_ADDR_W-1:0] beat_addr;
  logic beat_first;
  logic beat_last;
  logic piece_end;
  strb_t beat_lanes;
  byp_burst_t walk_burst;
  logic [BANK_W-1:0] beat_bank;
  logic beat_half;
  logic w_hs;
  logic w_store;
  byp_piece_idx_t open_slot_q;
  byp_piece_idx_t beat_slot;
  logic [NUM_BANKS-1:0] free_any;
  byp_piece_idx_t [NUM_BANKS-1:0] free_slot;
  strb_t beat_strb;
  logic half_touched;

  // BUFFER RAM
  logic ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [RAM_W-1:0] ram_wr_data;
  logic [RAM_W-1:0] ram_wr_mask;
  logic ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [RAM_W-1:0] ram_rd_data;

  // BURST RING
  assign burst_room = !ring_valid_q[alloc_ptr_q];
  assign walk_burst = ring_q[walk_ptr_q];

  // A free slot takes the decoded burst in every cycle, so the late push stays off the ring's enables.
  always_ff @(posedge clk) begin
    if (burst_room) begin
      ring_q[alloc_ptr_q] <= burst_in;
    end
  end

  // W WALK
  // One burst at a time takes W beats, in AW order. A beat that starts a piece takes a slot in its bank.
  assign walk_load = !walk_active && ring_valid_q[walk_ptr_q] && !ring_walked_q[walk_ptr_q];

  rwz_byp_split u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (walk_load),
      .load_addr (walk_burst.addr),
      .load_len  (walk_burst.len),
      .load_size (walk_burst.size),
      .load_burst(walk_burst.burst),
      .step      (w_hs),
      .active    (walk_active),
      .beat_addr (beat_addr),
      .beat_first(beat_first),
      .beat_last (beat_last),
      .piece_end (piece_end),
      .beat_lanes(beat_lanes)
  );

  assign beat_bank = beat_addr[LINE_OFFSET_W+:BANK_W];
  assign beat_half = beat_addr[LINE_OFFSET_W-1];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_free
    always_comb begin
      free_any[b]  = 1'b0;
      free_slot[b] = '0;
      for (int s = BYP_PIECES - 1; s >= 0; s--) begin
        if (!slot_valid_q[b][s]) begin
          free_any[b]  = 1'b1;
          free_slot[b] = byp_piece_idx_t'(s);
        end
      end
    end
  end

  assign byp_wready = open && walk_active && (!walk_burst.ok || !beat_first || free_any[beat_bank]);
  assign w_hs = byp_wvalid && byp_wready;
  assign w_store = w_hs && walk_burst.ok;
  assign beat_slot = beat_first ? free_slot[beat_bank] : open_slot_q;

  // WLAST is implied by the burst length, and the checker compares the two. The walk needs no ID or window.
  logic unused_walk;

  assign unused_walk = byp_wlast ^ (^walk_burst.id) ^ (^walk_burst.win);

  always_ff @(posedge clk) begin
    if (w_store && beat_first) begin
      open_slot_q <= beat_slot;
    end
  end

  // STROBE MERGE
  // Strobes outside the beat's lanes are dropped. The first beat of a piece into each half clears that
  // half's stored strobes, and later beats add theirs, so a half never written keeps zero strobes.
  assign beat_strb = byp_wstrb & beat_lanes;
  assign half_touched = !beat_first && slot_touched_q[beat_bank][beat_slot][beat_half];

  assign ram_wr_en = w_store;
  assign ram_wr_addr = {beat_bank, beat_slot, beat_half};
  assign ram_wr_data = {half_touched ? '1 : beat_strb, byp_wdata};
  assign ram_wr_mask = {half_touched ? beat_strb : '1, strobe_bits(beat_strb)};

  rwz_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask)
  );

  // ISSUE QUEUES
  // A piece goes to its bank once its last W beat is stored, in the order the pieces were cut.
  logic [NUM_BANKS-1:0] issue_push;
  issue_t [NUM_BANKS-1:0] issue_head;
  logic [NUM_BANKS-1:0][ISSUE_CNT_W-1:0] issue_count;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_issue
    assign issue_push[b] = w_store && piece_end && (beat_bank == BANK_W'(b));

    // never full by construction
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_fifo #(
        .WIDTH($bits(issue_t)),
        .DEPTH(BYP_PIECES)
    ) u_issue_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(issue_push[b]),
        .push_ready(),
        .push_data (issue_t'{piece: beat_slot, line: beat_addr[AXI_ADDR_W-1:LINE_OFFSET_W]}),
        .pop_valid (wr_piece_valid[b]),
        .pop_ready (wr_piece_ready[b]),
        .pop_data  (issue_head[b]),
        .count     (issue_count[b])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign wr_piece[b] = '{write: 1'b1, piece: issue_head[b].piece, line: issue_head[b].line};
  end

  // SEND TO THE MEMORY MASTER
  // Each bank sends the two beats of one piece at a time. The RAM read port alternates between banks,
  // and a read issues only while the bank's output queue and the read in flight leave room.
  logic [NUM_BANKS-1:0] cur_valid_q;
  byp_piece_idx_t [NUM_BANKS-1:0] cur_slot_q;
  logic [NUM_BANKS-1:0] cur_beat_q;
  logic [NUM_BANKS-1:0] pick_valid;
  byp_piece_idx_t [NUM_BANKS-1:0] pick_slot;
  logic [NUM_BANKS-1:0] pick_load;
  logic [NUM_BANKS-1:0] rd_want;
  logic [NUM_BANKS-1:0] rd_grant;
  logic [NUM_BANKS-1:0][OUT_CNT_W-1:0] out_count;
  logic prio_q;
  logic rd_valid_q;
  logic [BANK_W-1:0] rd_bank_q;
  byp_piece_idx_t rd_slot_q;
  logic rd_beat_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_send
    // grant index only
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_rr_arb #(
        .N(BYP_PIECES)
    ) u_pick_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (slot_go_q[b] & ~slot_sent_q[b]),
        .advance    (pick_load[b]),
        .grant      (),
        .grant_idx  (pick_slot[b]),
        .grant_valid(pick_valid[b])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign pick_load[b] = !cur_valid_q[b] && pick_valid[b];
    assign rd_want[b] = cur_valid_q[b] &&
        ((out_count[b] + OUT_CNT_W'(rd_valid_q && (rd_bank_q == BANK_W'(b)))) < OUT_CNT_W'(OUT_DEPTH));
  end

  always_comb begin
    rd_grant = '0;
    if (rd_want[0] && (!rd_want[1] || !prio_q)) begin
      rd_grant[0] = 1'b1;
    end else if (rd_want[1]) begin
      rd_grant[1] = 1'b1;
    end
  end

  assign ram_rd_en = (rd_grant != '0);
  assign ram_rd_addr = rd_grant[1] ? {1'b1, cur_slot_q[1], cur_beat_q[1]} :
      {1'b0, cur_slot_q[0], cur_beat_q[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= '0;
      cur_beat_q <= '0;
      prio_q <= 1'b0;
      rd_valid_q <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pick_load[b]) begin
          cur_valid_q[b] <= 1'b1;
          cur_beat_q[b]  <= 1'b0;
        end else if (rd_grant[b]) begin
          cur_valid_q[b] <= !cur_beat_q[b];
          cur_beat_q[b]  <= 1'b1;
        end
      end
      if (ram_rd_en) begin
        prio_q <= rd_grant[0];
      end
      rd_valid_q <= ram_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pick_load[b]) begin
        cur_slot_q[b] <= pick_slot[b];
      end
    end
    if (ram_rd_en) begin
      rd_bank_q <= BANK_W'(rd_grant[1]);
      rd_slot_q <= rd_grant[1] ? cur_slot_q[1] : cur_slot_q[0];
      rd_beat_q <= rd_grant[1] ? cur_beat_q[1] : cur_beat_q[0];
    end
  end

  // OUTPUT QUEUES
  byp_wb_beat_t out_push_data;
  strb_t rd_strb;

  assign rd_strb = slot_touched_q[rd_bank_q][rd_slot_q][rd_beat_q] ? ram_rd_data[RAM_W-1:BEAT_W] : '0;
  assign out_push_data = '{
          entry: slot_entry_q[rd_bank_q][rd_slot_q],
          piece: rd_slot_q,
          line: slot_line_q[rd_bank_q][rd_slot_q],
          last: rd_beat_q,
          llc_keep: slot_keep_q[rd_bank_q][rd_slot_q],
          strb: rd_strb,
          data: ram_rd_data[BEAT_W-1:0]
      };

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_out
    // room by construction
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_fifo #(
        .WIDTH($bits(byp_wb_beat_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rd_valid_q && (rd_bank_q == BANK_W'(b))),
        .push_ready(),
        .push_data (out_push_data),
        .pop_valid (byp_mem_wb_valid[b]),
        .pop_ready (mem_byp_wb_ready[b]),
        .pop_data  (byp_mem_wb[b]),
        .count     (out_count[b])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_go_q <= '0;
      slot_sent_q <= '0;
      slot_touched_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (mem_byp_b_valid[b]) begin
          slot_valid_q[b][mem_byp_b[b].piece] <= 1'b0;
          slot_go_q[b][mem_byp_b[b].piece] <= 1'b0;
          slot_sent_q[b][mem_byp_b[b].piece] <= 1'b0;
        end
        if (trk_byp_wr_go_valid[b]) begin
          slot_go_q[b][trk_byp_wr_go[b].piece] <= 1'b1;
        end
        if (pick_load[b]) begin
          slot_sent_q[b][pick_slot[b]] <= 1'b1;
        end
      end
      if (w_store) begin
        slot_valid_q[beat_bank][beat_slot] <= 1'b1;
        if (beat_first) begin
          slot_touched_q[beat_bank][beat_slot] <= '0;
        end
        slot_touched_q[beat_bank][beat_slot][beat_half] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_store && beat_first) begin
      slot_line_q[beat_bank][beat_slot] <= beat_addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      slot_tag_q[beat_bank][beat_slot]  <= walk_ptr_q;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (trk_byp_wr_go_valid[b]) begin
        slot_entry_q[b][trk_byp_wr_go[b].piece] <= trk_byp_wr_go[b].entry;
        slot_keep_q[b][trk_byp_wr_go[b].piece]  <= trk_byp_wr_go[b].llc_keep;
      end
    end
  end

  // B IN AW ORDER
  // A burst answers once all its W beats are taken and no slot of it waits for memory.
  logic head_pending;
  logic head_done;
  logic bvalid_q;
  logic [BYP_ID_W-1:0] bid_q;
  logic [AXI_RESP_W-1:0] bresp_q;
  logic b_load;

  always_comb begin
    head_pending = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < BYP_PIECES; s++) begin
        if (slot_valid_q[b][s] && (slot_tag_q[b][s] == resp_ptr_q)) begin
          head_pending = 1'b1;
        end
      end
    end
  end

  assign head_done = ring_valid_q[resp_ptr_q] && ring_walked_q[resp_ptr_q] && !head_pending;
  assign b_load = head_done && (!bvalid_q || byp_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (!bvalid_q || byp_bready) begin
      bvalid_q <= head_done;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      bid_q <= ring_q[resp_ptr_q].id;
      bresp_q <= !ring_q[resp_ptr_q].ok ? AXI_RESP_DECERR :
          ring_err_q[resp_ptr_q] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign byp_bvalid = bvalid_q;
  assign byp_bid = bid_q;
  assign byp_bresp = bresp_q;

  // RING STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
      ring_walked_q <= '0;
      ring_err_q <= '0;
      alloc_ptr_q <= '0;
      walk_ptr_q <= '0;
      resp_ptr_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (mem_byp_b_valid[b] && mem_byp_b[b].err) begin
          ring_err_q[slot_tag_q[b][mem_byp_b[b].piece]] <= 1'b1;
        end
      end
      if (w_hs && beat_last) begin
        ring_walked_q[walk_ptr_q] <= 1'b1;
        walk_ptr_q <= walk_ptr_q + 1'b1;
      end
      if (b_load) begin
        ring_valid_q[resp_ptr_q] <= 1'b0;
        resp_ptr_q <= resp_ptr_q + 1'b1;
      end
      if (burst_push) begin
        ring_valid_q[alloc_ptr_q] <= 1'b1;
        ring_walked_q[alloc_ptr_q] <= 1'b0;
        ring_err_q[alloc_ptr_q] <= 1'b0;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  // STATUS
  rwz_byp_win_busy u_win_busy (
      .burst_valid(ring_valid_q),
      .bursts     (ring_q),
      .win_busy   (wr_win_busy)
  );

endmodule
