// In-order queue of the data ops of one LLC sub-array, taking several pushes a cycle.
module rwz_llc_data_queue
  import rwz_pkg::*;
#(
    parameter  int unsigned DEPTH      = LLC_QUEUE_DEPTH,
    parameter  int unsigned PUSH_PORTS = 4,
    localparam int unsigned PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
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

    output logic [CNT_W-1:0] count
);

  localparam int unsigned OFFSET_W = $clog2(PUSH_PORTS + 1);

  llc_queue_op_t data_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic [PUSH_PORTS-1:0][PTR_W-1:0] push_ptr;
  logic [OFFSET_W-1:0] push_count;
  logic [PTR_W-1:0] wr_ptr_next;

  // wraps a pointer advanced by at most DEPTH - 1
  function automatic logic [PTR_W-1:0] wrap(input logic [PTR_W:0] sum);
    if (sum >= (PTR_W + 1)'(DEPTH)) begin
      wrap = PTR_W'(sum - (PTR_W + 1)'(DEPTH));
    end else begin
      wrap = PTR_W'(sum);
    end
  endfunction

  // PUSH POSITIONS
  always_comb begin
    push_count = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      push_ptr[port] = wrap({1'b0, wr_ptr_q} + (PTR_W + 1)'(push_count));
      push_count = push_count + OFFSET_W'(push_valid[port]);
    end
  end

  assign wr_ptr_next = wrap({1'b0, wr_ptr_q} + (PTR_W + 1)'(push_count));

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_next;
      if (pop) begin
        rd_ptr_q <= wrap({1'b0, rd_ptr_q} + (PTR_W + 1)'(1));
      end
      count_q <= count_q + CNT_W'(push_count) - CNT_W'(pop);
    end
  end

  // STORAGE
  for (genvar place = 0; place < DEPTH; place++) begin : g_place
    logic          write;
    llc_queue_op_t write_data;

    always_comb begin
      write = 1'b0;
      write_data = push[0];
      for (int port = 0; port < PUSH_PORTS; port++) begin
        if (push_valid[port] && (push_ptr[port] == PTR_W'(place))) begin
          write = 1'b1;
          write_data = push[port];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        data_q[place] <= write_data;
      end
    end
  end

  assign head_valid = (count_q != '0);
  assign head = data_q[rd_ptr_q];
  assign count = count_q;

endmodule
