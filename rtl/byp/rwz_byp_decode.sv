// Address decode of one bypass channel.
module rwz_byp_decode
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open,   // init walk done

    // AXI4 ADDRESS CHANNEL
    input  logic [   BYP_ID_W-1:0] a_id,
    input  logic [ AXI_ADDR_W-1:0] a_addr,
    input  logic [  AXI_LEN_W-1:0] a_len,
    input  logic [ AXI_SIZE_W-1:0] a_size,
    input  logic [AXI_BURST_W-1:0] a_burst,
    input  logic                   a_valid,
    output logic                   a_ready,

    // WINDOWS AND HOLDS
    input win_t        [NUM_WINDOWS-1:0] dec_byp_win,
    input page_range_t [            1:0] rcfg_byp_hold,

    // DECODED BURST
    output logic       dec_valid,
    output byp_burst_t dec_burst,
    input  logic       dec_ready,
    output logic       dec_busy    // a burst is queued here
);

  localparam int unsigned A_DEPTH = 2;
  localparam int unsigned END_W = PAGE_LSB + 2;  // up to 256 beats of 32 bytes past the page start

  typedef struct packed {
    logic [BYP_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
  } a_entry_t;

  a_entry_t a_push;
  a_entry_t head;
  logic head_valid;
  logic a_push_ready;
  page_t page;
  logic legal;
  logic held;
  logic win_hit;
  window_idx_t win_idx;

  // ADDRESS QUEUE
  // Ready comes from the queue's registered count, so it never looks at the offered address.
  assign a_push  = '{id: a_id, addr: a_addr, len: a_len, size: a_size, burst: a_burst};
  assign a_ready = open && a_push_ready;

  // occupancy not needed
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(a_entry_t)),
      .DEPTH(A_DEPTH)
  ) u_a_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(a_valid && open),
      .push_ready(a_push_ready),
      .push_data (a_push),
      .pop_valid (head_valid),
      .pop_ready (dec_valid && dec_ready),
      .pop_data  (head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign page = head.addr[AXI_ADDR_W-1:PAGE_LSB];

  // BURST RULES
  logic [PAGE_LSB-1:0] size_mask;
  logic [PAGE_LSB-1:0] start_aligned;
  logic [END_W-1:0] incr_end;

  assign size_mask = PAGE_LSB'((1 << head.size) - 1);
  assign start_aligned = head.addr[PAGE_LSB-1:0] & ~size_mask;
  assign incr_end = END_W'(start_aligned) + (END_W'({1'b0, head.len} + 9'd1) << head.size);

  always_comb begin
    legal = (head.size <= AXI_SIZE_W'($clog2(AXI_STRB_W)));
    unique case (head.burst)
      AXI_BURST_INCR: legal = legal && (incr_end <= END_W'(1 << PAGE_LSB));
      AXI_BURST_WRAP:
      legal = legal &&
          ((head.len == 8'd1) || (head.len == 8'd3) || (head.len == 8'd7) || (head.len == 8'd15)) &&
          ((head.addr[PAGE_LSB-1:0] & size_mask) == '0);
      AXI_BURST_FIXED: legal = legal && (head.len <= 8'd15);
      default: legal = 1'b0;
    endcase
  end

  // WINDOW MATCH
  // The lowest active NC window holding the start page serves the burst.
  always_comb begin
    win_hit = 1'b0;
    win_idx = '0;
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (dec_byp_win[w].nc && (page >= dec_byp_win[w].base) && (page <= dec_byp_win[w].limit)) begin
        win_hit = 1'b1;
        win_idx = window_idx_t'(w);
      end
    end
  end

  // HOLDS
  always_comb begin
    held = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (rcfg_byp_hold[r].valid && (page >= rcfg_byp_hold[r].base) && (page <= rcfg_byp_hold[r].limit)) begin
        held = 1'b1;
      end
    end
  end

  // DECODED BURST
  assign dec_valid = head_valid && !held;
  assign dec_burst = '{
          id: head.id,
          addr: head.addr,
          len: head.len,
          size: head.size,
          burst: head.burst,
          ok: legal && win_hit,
          win: win_idx
      };
  assign dec_busy = head_valid;

endmodule
