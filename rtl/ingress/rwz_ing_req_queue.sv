// Request queue of one core and bank, with the hold flag of its head kept one cycle ahead of the arbiter.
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
    output logic      room_next,   // room in the next cycle, whatever that cycle pops
    output logic      any_next,    // a request is queued in the next cycle
    output logic      head_valid,
    output core_req_t head,

    // RANGE HOLD
    input  page_range_t [1:0] hold_range,
    input  logic              hold_active,  // a range is valid
    output logic              head_held     // the head may not be granted this cycle
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  core_req_t [DEPTH-1:0] slot_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [DEPTH-1:0] fill_q;  // thermometer code of the occupancy
  logic [DEPTH-1:0] fill_popped;
  logic [DEPTH-1:0] fill_d;
  logic head_held_q;
  logic head_in_range;
  page_t head_page;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // OCCUPANCY
  // Requests stay in their slot and the head is picked by a read pointer. A pop, which comes late
  // from stage A, then moves only the pointers and the occupancy, not the stored requests.
  assign fill_popped = pop ? (fill_q >> 1) : fill_q;
  assign fill_d = push ? {fill_popped[DEPTH-2:0], 1'b1} : fill_popped;

  assign room = !fill_q[DEPTH-1];
  assign room_next = !fill_d[DEPTH-1];
  assign any_next = fill_d[0];
  assign head_valid = fill_q[0];
  assign head = slot_q[read_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
    end else begin
      if (push || pop) begin
        fill_q <= fill_d;
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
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
  // is held while any range is valid, which costs one cycle per head only during a window change.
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
      head_held_q <= 1'b0;
    end else begin
      head_held_q <= hold_active && (!(head_valid && !pop) || head_in_range);
    end
  end

  assign head_held = head_held_q;

endmodule
