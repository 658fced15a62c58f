// Request queue of one core and bank.
module rwz_ing_req_queue
  import rwz_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic      push,
    input  core_req_t push_data,
    input  logic      pop,
    output logic      room,        // room in this cycle
    output logic      room_kept,   // room in the next cycle even if this cycle pops nothing
    output logic      head_valid,
    output core_req_t head,

    // RANGE HOLD
    input  page_range_t [1:0] hold_range,
    input  logic              hold_active,  // a range is valid
    output logic              head_held     // head held this cycle
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  core_req_t [DEPTH-1:0] slot_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr_q;
  logic [DEPTH-1:0] fill_q;  // thermometer code of the occupancy, without the last cycle's pop
  logic [DEPTH-1:0] fill;
  logic [DEPTH-1:0] fill_d;
  logic popped_q;  // head popped last cycle
  logic hold_seen_q;
  logic head_held_q;
  logic head_in_range;
  page_t head_page;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // OCCUPANCY
  // Requests stay in their slot and the head is picked by a read pointer. A pop comes late from
  // stage A, so it is only registered, and the next cycle applies it to the occupancy and the read
  // pointer before anything reads them. The room kept for REQ ready ignores the pop of this cycle.
  assign fill = popped_q ? (fill_q >> 1) : fill_q;
  assign read_ptr = popped_q ? next_ptr(read_ptr_q) : read_ptr_q;
  assign fill_d = push ? {fill[DEPTH-2:0], 1'b1} : fill;

  assign room = !fill[DEPTH-1];
  assign room_kept = push ? !fill[DEPTH-2] : !fill[DEPTH-1];
  assign head_valid = fill[0];
  assign head = slot_q[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      popped_q <= 1'b0;
    end else begin
      fill_q <= fill_d;
      read_ptr_q <= read_ptr;
      popped_q <= pop;
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
    end
  end

  // STORAGE
  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    always_ff @(posedge clk) begin
      if (push && (write_ptr_q == PTR_W'(i))) begin
        slot_q[i] <= push_data;
      end
    end
  end

  // HEAD FLAG
  // The flag is a flop computed from the registered head and used in the next cycle, so the compare
  // stays off the path from the queue to stage A. A head that is new in a cycle has no flag yet and
  // is held while any range was valid, which costs one cycle per head only during a window change.
  assign head_page = head.addr[LINE_ADDR_W-1-:PAGE_W];

  always_comb begin
    head_in_range = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (hold_range[r].valid && (head_page >= hold_range[r].base) &&
          (head_page <= hold_range[r].limit)) begin
        head_in_range = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_seen_q <= 1'b0;
      head_held_q <= 1'b0;
    end else begin
      hold_seen_q <= hold_active;
      head_held_q <= hold_active && (!head_valid || head_in_range);
    end
  end

  assign head_held = head_held_q || (hold_seen_q && popped_q);

endmodule
