// In-order queue of the data ops of one LLC sub-array, taking several pushes a cycle.
module rwz_llc_data_queue
  import rwz_pkg::*;
#(
    parameter  int unsigned DEPTH      = LLC_QUEUE_DEPTH,
    parameter  int unsigned PUSH_PORTS = 4,
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // PUSH, lower port first in queue order
    input logic          [PUSH_PORTS-1:0] push_valid,
    input llc_queue_op_t [PUSH_PORTS-1:0] push,

    // HEAD
    output logic          head_valid,
    output llc_queue_op_t head,
    input  logic          pop,
    output logic          early_valid,  // empty queue, port 0 pushes
    input  logic          early_pop,    // that push leaves at once

    // OP BEHIND THE HEAD
    output logic          next_valid,
    output llc_queue_op_t next,
    output logic          enter_valid,  // op that moves up this cycle if a place is free
    output llc_queue_op_t enter,

    output logic [CNT_W-1:0] count
);

  // The head and the op behind it sit in registers of their own, so the array address and the
  // writeback-buffer read leave from flops. The others wait in a ring of DEPTH - 1 places.
  localparam int unsigned RING = DEPTH - 1;
  localparam int unsigned PTR_W = (RING > 1) ? $clog2(RING) : 1;
  localparam int unsigned RING_CNT_W = $clog2(RING + 1);
  localparam int unsigned OFFSET_W = $clog2(PUSH_PORTS + 1);

  llc_queue_op_t data_q[RING];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [RING_CNT_W-1:0] ring_count_q;
  logic head_valid_q;
  llc_queue_op_t head_q;
  logic next_valid_q;
  llc_queue_op_t next_q;

  logic ring_empty;
  logic shift;
  logic head_load;
  logic next_load;
  logic ring_skip;
  logic [OFFSET_W-1:0] push_count;
  llc_queue_op_t [PUSH_PORTS-1:0] ranked;  // the valid pushes in port order, lowest rank first
  logic [PUSH_PORTS-1:0] ranked_valid;
  logic [PUSH_PORTS-1:0][PTR_W-1:0] rank_ptr;

  // wraps a pointer advanced by at most RING
  function automatic logic [PTR_W-1:0] wrap(input logic [PTR_W:0] sum);
    if (sum >= (PTR_W + 1)'(RING)) begin
      wrap = PTR_W'(sum - (PTR_W + 1)'(RING));
    end else begin
      wrap = PTR_W'(sum);
    end
  endfunction

  // PUSH ORDER
  // The valid pushes are gathered from the last port to the first, so that the valid of port 0, the
  // latest input, passes one multiplexer on its way to the ring.
  always_comb begin
    ranked = '0;
    ranked_valid = '0;
    for (int port = PUSH_PORTS - 1; port >= 0; port--) begin
      if (push_valid[port]) begin
        ranked = {ranked[PUSH_PORTS-2:0], push[port]};
        ranked_valid = {ranked_valid[PUSH_PORTS-2:0], 1'b1};
      end
    end
  end

  always_comb begin
    push_count = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      push_count = push_count + OFFSET_W'(push_valid[port]);
    end
  end

  // HEAD AND NEXT CHOICE
  // On a pop the op behind the head moves up. One op a cycle then moves into a free head or next place:
  // the oldest op of the ring, or with the ring empty the first push of the cycle. Every push is written
  // to the ring all the same, and a push taken by the head or next place is skipped there, so the ring's
  // write enables never wait for the pop.
  assign ring_empty = (ring_count_q == '0);
  assign shift = pop && next_valid_q;
  assign head_load = !head_valid_q || (pop && !next_valid_q);
  assign next_load = !next_valid_q || pop;
  assign enter_valid = !ring_empty || ranked_valid[0];
  assign enter = ring_empty ? ranked[0] : data_q[rd_ptr_q];
  assign ring_skip = (head_load || next_load) && enter_valid;

  // An early issue takes the first push from an empty queue. It is then skipped in the ring as if the head
  // had taken it, the head stays empty, and the other pushes of the cycle move up from the ring.
  assign early_valid = !head_valid_q && ring_empty && push_valid[0];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ring_count_q <= '0;
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      wr_ptr_q <= wrap({1'b0, wr_ptr_q} + (PTR_W + 1)'(push_count));
      if (ring_skip) begin
        rd_ptr_q <= wrap({1'b0, rd_ptr_q} + (PTR_W + 1)'(1));
      end
      ring_count_q <= ring_count_q + RING_CNT_W'(push_count) - RING_CNT_W'(ring_skip);
      if (head_load) begin
        head_valid_q <= enter_valid && !early_pop;
      end
      if (next_load) begin
        next_valid_q <= !head_load && enter_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      head_q <= next_q;
    end else if (head_load && enter_valid) begin
      head_q <= enter;
    end
    if (next_load && !head_load && enter_valid) begin
      next_q <= enter;
    end
  end

  // STORAGE
  // The place of each rank comes from flops alone.
  for (genvar rank = 0; rank < PUSH_PORTS; rank++) begin : g_rank_ptr
    assign rank_ptr[rank] = wrap({1'b0, wr_ptr_q} + (PTR_W + 1)'(rank));
  end

  for (genvar place = 0; place < RING; place++) begin : g_place
    logic          write;
    llc_queue_op_t write_data;

    always_comb begin
      write = 1'b0;
      write_data = ranked[0];
      for (int rank = 0; rank < PUSH_PORTS; rank++) begin
        if ((rank_ptr[rank] == PTR_W'(place)) && ranked_valid[rank]) begin
          write = 1'b1;
          write_data = ranked[rank];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        data_q[place] <= write_data;
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head = head_q;
  assign next_valid = next_valid_q;
  assign next = next_q;
  assign count = CNT_W'(ring_count_q) + CNT_W'(head_valid_q) + CNT_W'(next_valid_q);

endmodule
