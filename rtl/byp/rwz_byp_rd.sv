// Read side of the bypass unit.
module rwz_byp_rd
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DECODED BURSTS
    input  logic       burst_push,
    input  byp_burst_t burst_in,
    output logic       burst_room,

    // AXI4 READ DATA
    output logic [  BYP_ID_W-1:0] byp_rid,
    output logic [AXI_DATA_W-1:0] byp_rdata,
    output logic [AXI_RESP_W-1:0] byp_rresp,
    output logic                  byp_rlast,
    output logic                  byp_rvalid,
    input  logic                  byp_rready,

    // PIECES TO THE BANKS
    output logic       [NUM_BANKS-1:0] rd_piece_valid,
    output byp_piece_t [NUM_BANKS-1:0] rd_piece,
    input  logic       [NUM_BANKS-1:0] rd_piece_ready,
    input  logic       [NUM_BANKS-1:0] mem_byp_r_valid,
    input  byp_rbeat_t [NUM_BANKS-1:0] mem_byp_r,

    // STATUS
    output logic [NUM_WINDOWS-1:0] rd_win_busy
);

  localparam int unsigned RAM_DEPTH = BYP_PIECES * BEATS_PER_LINE;
  localparam int unsigned ORDER_DEPTH = NUM_BANKS * BYP_PIECES;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned ISSUE_CNT_W = $clog2(BYP_PIECES + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [BYP_PIECES-1:0] piece_vec_t;

  typedef struct packed {
    byp_piece_idx_t piece;
    line_addr_t     line;
  } issue_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    byp_piece_idx_t    piece;
  } order_t;

  typedef struct packed {
    logic [BYP_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } r_entry_t;

  // BURST RING
  logic [BYP_BURSTS-1:0] ring_valid_q;
  logic [BYP_BURSTS-1:0] ring_issued_q;  // every piece cut and sent
  byp_burst_t ring_q[BYP_BURSTS];
  byp_burst_idx_t alloc_ptr_q;
  byp_burst_idx_t issue_ptr_q;
  byp_burst_idx_t resp_ptr_q;

  // PIECE SLOTS, per bank
  piece_vec_t [NUM_BANKS-1:0] slot_valid_q;  // held from cut to last R
  logic [NUM_BANKS-1:0][BYP_PIECES-1:0][BEATS_PER_LINE-1:0] slot_have_q;  // beats in the RAM
  piece_vec_t [NUM_BANKS-1:0] slot_err_q;  // memory error seen

  assign burst_room = !ring_valid_q[alloc_ptr_q];

  // A free slot takes the decoded burst in every cycle, so the late push stays off the ring's enables.
  always_ff @(posedge clk) begin
    if (burst_room) begin
      ring_q[alloc_ptr_q] <= burst_in;
    end
  end

  // CUT
  // A piece is cut only when a slot of its bank is free, so its beats always have room. A DECERR burst
  // is passed over.
  byp_burst_t cut_burst;
  logic cut_load;
  logic cut_skip;
  logic cut_active;
  logic [AXI_ADDR_W-1:0] cut_addr;
  logic cut_first;
  logic cut_last;
  logic cut_piece_end;
  logic [BANK_W-1:0] cut_bank;
  logic cut_step;
  logic cut_alloc;
  logic [NUM_BANKS-1:0] free_any;
  byp_piece_idx_t [NUM_BANKS-1:0] free_slot;
  logic order_push_ready;

  assign cut_burst = ring_q[issue_ptr_q];
  assign cut_load = !cut_active && ring_valid_q[issue_ptr_q] && !ring_issued_q[issue_ptr_q] && cut_burst.ok;
  assign cut_skip = !cut_active && ring_valid_q[issue_ptr_q] && !ring_issued_q[issue_ptr_q] && !cut_burst.ok;

  // only piece ends used
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_byp_split u_cut (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (cut_load),
      .load_addr (cut_burst.addr),
      .load_len  (cut_burst.len),
      .load_size (cut_burst.size),
      .load_burst(cut_burst.burst),
      .step      (cut_step),
      .active    (cut_active),
      .beat_addr (cut_addr),
      .beat_first(cut_first),
      .beat_last (cut_last),
      .piece_end (cut_piece_end),
      .beat_lanes()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cut_bank = cut_addr[LINE_OFFSET_W+:BANK_W];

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

  assign cut_step  = cut_active && (!cut_first || (free_any[cut_bank] && order_push_ready));
  assign cut_alloc = cut_step && cut_first;

  // piece ends unused here
  logic unused_cut;

  assign unused_cut = cut_piece_end ^ (^cut_burst.id) ^ (^cut_burst.win) ^
      (^cut_addr[LINE_OFFSET_W-1:0]);

  // ISSUE QUEUES
  logic [NUM_BANKS-1:0] issue_push;
  issue_t [NUM_BANKS-1:0] issue_head;
  logic [NUM_BANKS-1:0][ISSUE_CNT_W-1:0] issue_count;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_issue
    assign issue_push[b] = cut_alloc && (cut_bank == BANK_W'(b));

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
        .push_data (issue_t'{piece: free_slot[b], line: cut_addr[AXI_ADDR_W-1:LINE_OFFSET_W]}),
        .pop_valid (rd_piece_valid[b]),
        .pop_ready (rd_piece_ready[b]),
        .pop_data  (issue_head[b]),
        .count     (issue_count[b])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign rd_piece[b] = '{write: 1'b0, piece: issue_head[b].piece, line: issue_head[b].line};
  end

  // PIECE ORDER
  logic order_valid;
  order_t order_head;
  logic order_pop;
  logic [ORDER_CNT_W-1:0] order_count;

  rwz_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cut_alloc),
      .push_ready(order_push_ready),
      .push_data (order_t'{bank: cut_bank, piece: free_slot[cut_bank]}),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // READ DATA RAMS
  // Each bank has its own RAM, since both banks may deliver a beat in the same cycle.
  logic [NUM_BANKS-1:0] ram_rd_en;
  beat_t [NUM_BANKS-1:0] ram_rd_data;
  logic emit_half;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ram
    rwz_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(BEAT_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en[b]),
        .rd_addr({order_head.piece, emit_half}),
        .rd_data(ram_rd_data[b]),
        .wr_en  (mem_byp_r_valid[b]),
        .wr_addr({mem_byp_r[b].piece, mem_byp_r[b].beat}),
        .wr_data(mem_byp_r[b].data),
        .wr_mask('1)
    );
  end

  // R SIDE
  // The R side walks each burst again, beat by beat, and reads each beat's half of its piece's line
  // once both halves are in. A DECERR burst returns its beats with zero data.
  byp_burst_t resp_burst;
  logic resp_load;
  logic resp_active;
  logic [AXI_ADDR_W-1:0] resp_addr;
  logic resp_last;
  logic resp_piece_end;
  logic piece_ready;
  logic out_room;
  logic emit;
  logic emit_data;
  logic [OUT_CNT_W-1:0] out_count;
  logic rd_valid_q;
  logic rd_zero_q;
  logic [BANK_W-1:0] rd_bank_q;
  r_entry_t rd_meta_q;

  assign resp_burst = ring_q[resp_ptr_q];
  assign resp_load  = !resp_active && ring_valid_q[resp_ptr_q];

  // half, place and end used
  logic resp_first;
  logic [AXI_STRB_W-1:0] resp_lanes;
  logic unused_resp;

  rwz_byp_split u_resp (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (resp_load),
      .load_addr (resp_burst.addr),
      .load_len  (resp_burst.len),
      .load_size (resp_burst.size),
      .load_burst(resp_burst.burst),
      .step      (emit),
      .active    (resp_active),
      .beat_addr (resp_addr),
      .beat_first(resp_first),
      .beat_last (resp_last),
      .piece_end (resp_piece_end),
      .beat_lanes(resp_lanes)
  );

  assign unused_resp = resp_first ^ (^resp_burst.win) ^ (^resp_lanes) ^
      (^resp_addr[AXI_ADDR_W-1:LINE_OFFSET_W]) ^ (^resp_addr[LINE_OFFSET_W-2:0]);

  assign emit_half = resp_addr[LINE_OFFSET_W-1];
  assign piece_ready = order_valid && (slot_have_q[order_head.bank][order_head.piece] == '1);
  assign out_room = (out_count + OUT_CNT_W'(rd_valid_q)) < OUT_CNT_W'(OUT_DEPTH);
  // The last beat waits until the cut has left the burst, so the R side never passes the cut.
  assign emit = resp_active && out_room && (!resp_burst.ok || piece_ready) &&
      (!resp_last || ring_issued_q[resp_ptr_q]);
  assign emit_data = emit && resp_burst.ok;
  assign order_pop = emit_data && resp_piece_end;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rd_en
    assign ram_rd_en[b] = emit_data && (order_head.bank == BANK_W'(b));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      rd_zero_q <= !resp_burst.ok;
      rd_bank_q <= order_head.bank;
      rd_meta_q <= '{
          id: resp_burst.id,
          resp:
          !
          resp_burst.ok
          ?
          AXI_RESP_DECERR
          :
          slot_err_q[order_head.bank][order_head.piece]
          ?
          AXI_RESP_SLVERR
          :
          AXI_RESP_OKAY,
          last: resp_last,
          data: '0
      };
    end
  end

  r_entry_t out_push_data;
  r_entry_t out_head;

  always_comb begin
    out_push_data = rd_meta_q;
    out_push_data.data = rd_zero_q ? '0 : ram_rd_data[rd_bank_q];
  end

  // room by construction
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_valid_q),
      .push_ready(),
      .push_data (out_push_data),
      .pop_valid (byp_rvalid),
      .pop_ready (byp_rready),
      .pop_data  (out_head),
      .count     (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign byp_rid   = out_head.id;
  assign byp_rresp = out_head.resp;
  assign byp_rlast = out_head.last;
  assign byp_rdata = out_head.data;

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_have_q  <= '0;
      slot_err_q   <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (mem_byp_r_valid[b]) begin
          slot_have_q[b][mem_byp_r[b].piece][mem_byp_r[b].beat] <= 1'b1;
          if (mem_byp_r[b].err) begin
            slot_err_q[b][mem_byp_r[b].piece] <= 1'b1;
          end
        end
      end
      if (order_pop) begin
        slot_valid_q[order_head.bank][order_head.piece] <= 1'b0;
        slot_have_q[order_head.bank][order_head.piece]  <= '0;
        slot_err_q[order_head.bank][order_head.piece]   <= 1'b0;
      end
      if (cut_alloc) begin
        slot_valid_q[cut_bank][free_slot[cut_bank]] <= 1'b1;
      end
    end
  end

  // RING STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
      ring_issued_q <= '0;
      alloc_ptr_q <= '0;
      issue_ptr_q <= '0;
      resp_ptr_q <= '0;
    end else begin
      if (cut_skip || (cut_step && cut_last)) begin
        ring_issued_q[issue_ptr_q] <= 1'b1;
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (emit && resp_last) begin
        ring_valid_q[resp_ptr_q] <= 1'b0;
        resp_ptr_q <= resp_ptr_q + 1'b1;
      end
      if (burst_push) begin
        ring_valid_q[alloc_ptr_q] <= 1'b1;
        ring_issued_q[alloc_ptr_q] <= 1'b0;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  // STATUS
  rwz_byp_win_busy u_win_busy (
      .burst_valid(ring_valid_q),
      .bursts     (ring_q),
      .win_busy   (rd_win_busy)
  );

endmodule
