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

  logic  head_held_q;
  logic  head_in_range;
  page_t head_page;

  // The entries behind the head are not read.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_shift_queue #(
      .WIDTH($bits(core_req_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .room      (room),
      .room_next (room_next),
      .any_next  (any_next),
      .head_valid(head_valid),
      .head      (head),
      .held      (),
      .items     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
