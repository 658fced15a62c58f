// Proof properties of one LLC data sub-array, each a clocked assertion of one expression.
module rwz_llc_data_lane_prop
  import rwz_pkg::*;
#(
    parameter int unsigned PUSH_PORTS = LLC_POOL_OP_MAX + 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic          [PUSH_PORTS-1:0] push_valid,
    input llc_queue_op_t [PUSH_PORTS-1:0] push,
    input logic                           issue,
    input llc_queue_op_t                  pick,
    input logic                           r_ram_write,
    input llc_data_op_t                   r_op,
    input logic                           ram_en,
    input llc_line_idx_t                  ram_addr,
    input logic          [           7:0] pool_reserved,
    input logic          [           7:0] pool_used,
    input logic          [           7:0] queue_count,

    // state read by the strengthening invariants
    input logic          [           7:0] ring_count,
    input logic          [           7:0] rd_ptr,
    input logic          [           7:0] wr_ptr,
    input logic                           head_valid,
    input llc_queue_op_t                  head,
    input logic                           next_valid,
    input llc_queue_op_t                  next,
    input llc_queue_op_t                  ring            [LLC_QUEUE_DEPTH-1],
    input logic                           pool_ready,
    input logic                           x_valid,
    input llc_data_op_t                   x_op,
    input logic                           d_valid,
    input llc_data_op_t                   d_op,
    input logic                           r_valid,
    input logic                           r_ram_pending,

    // writeback-buffer lines
    input logic                           wb_rd_req,
    input logic                           wb_rd_grant,
    input wb_slot_t                       wb_rd_slot,
    input logic                           line_rd_buffer,
    input logic                           head_line,
    input logic                           head_wants,
    input logic          [           3:0] line_phase       // two bits a buffer
);

  // The environment writes MARK_A into the tag of one op and MARK_B into the tag of one other op.
  localparam tag_t MARK_A = tag_t'(1);
  localparam tag_t MARK_B = tag_t'(2);

  // MARKED PUSHES
  logic [PUSH_PORTS-1:0] push_a;
  logic [PUSH_PORTS-1:0] push_b;
  llc_line_idx_t push_a_line;
  llc_line_idx_t push_b_line;
  logic a_below_b;  // A on a lower port than B in the same cycle

  always_comb begin
    push_a_line = '0;
    push_b_line = '0;
    a_below_b = 1'b0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      push_a[port] = push_valid[port] && (push[port].op.tag == MARK_A);
      push_b[port] = push_valid[port] && (push[port].op.tag == MARK_B);
      if (push_a[port]) begin
        push_a_line = push[port].op.line;
      end
      if (push_b[port]) begin
        push_b_line = push[port].op.line;
      end
    end
    for (int low = 0; low < PUSH_PORTS; low++) begin
      for (int high = low + 1; high < PUSH_PORTS; high++) begin
        if (push_a[low] && push_b[high]) begin
          a_below_b = 1'b1;
        end
      end
    end
  end

  // ARRAY ACCESSES
  // The port takes one access a cycle: an issue, or the write-back of the op in R.
  llc_data_op_t access_op;
  logic access_a;
  logic access_b;
  logic issue_a;
  logic issue_b;

  assign access_op = r_ram_write ? r_op : pick.op;
  assign access_a = ram_en && (access_op.tag == MARK_A);
  assign access_b = ram_en && (access_op.tag == MARK_B);
  assign issue_a = issue && (pick.op.tag == MARK_A);
  assign issue_b = issue && (pick.op.tag == MARK_B);

  // HISTORY OF THE MARKED OPS
  logic a_pushed_q;
  llc_line_idx_t a_line_q;
  logic a_issued_q;
  logic b_pushed_q;
  llc_line_idx_t b_line_q;
  logic b_after_a_q;  // B was pushed behind A
  logic b_accessed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_pushed_q   <= 1'b0;
      a_issued_q   <= 1'b0;
      b_pushed_q   <= 1'b0;
      b_after_a_q  <= 1'b0;
      b_accessed_q <= 1'b0;
    end else begin
      if (push_a != '0) begin
        a_pushed_q <= 1'b1;
        a_line_q   <= push_a_line;
      end
      if (issue_a) begin
        a_issued_q <= 1'b1;
      end
      if (push_b != '0) begin
        b_pushed_q  <= 1'b1;
        b_line_q    <= push_b_line;
        b_after_a_q <= a_pushed_q || a_below_b;
      end
      if (access_b) begin
        b_accessed_q <= 1'b1;
      end
    end
  end

  logic a_known;
  logic b_known;
  llc_line_idx_t a_line;
  llc_line_idx_t b_line;
  logic b_after_a;

  assign a_known = a_pushed_q || (push_a != '0);
  assign b_known = b_pushed_q || (push_b != '0);
  assign a_line = a_pushed_q ? a_line_q : push_a_line;
  assign b_line = b_pushed_q ? b_line_q : push_b_line;
  assign b_after_a = b_pushed_q ? b_after_a_q : (a_pushed_q || a_below_b);

  // ORDER
  // Ops leave the queue in push order, and on one way every array access of an op, its write-back
  // included, comes before any access of an op pushed behind it.
  p_push_order :
  assert property (@(posedge clk) !rst_n || !(issue_b && b_after_a && !a_issued_q));
  p_way_order :
  assert property (@(posedge clk) !rst_n || !(access_a && b_accessed_q && b_after_a_q
      && (b_line_q == a_line_q)));

  // Every access of an op is on the line it was pushed with, and none comes before its push.
  p_access_line :
  assert property (@(posedge clk) !rst_n || ((!access_a || (a_known && (ram_addr == a_line)))
      && (!access_b || (b_known && (ram_addr == b_line)))));

  // BOUNDS
  p_pool_bound :
  assert property (@(posedge clk) !rst_n
      || ((9'(pool_reserved) + 9'(pool_used)) <= 9'(LLC_POOL_PLACES)));
  p_queue_bound :
  assert property (@(posedge clk) !rst_n || (32'(queue_count) <= LLC_QUEUE_DEPTH));

  // STRENGTHENING INVARIANTS
  // The induction step starts from any state in which these hold, and each is proved with the rest.
  localparam int unsigned RING = LLC_QUEUE_DEPTH - 1;

  function automatic logic may_write_back(input llc_op_e kind);
    may_write_back = (kind == LLC_OP_HIT_READ) || (kind == LLC_OP_MERGE);
  endfunction

  logic [RING-1:0] slot_valid;
  logic [RING-1:0][7:0] slot_rank;  // place behind the head, 1 for the oldest ring op
  logic [RING-1:0] ring_a;
  logic [RING-1:0] ring_b;
  logic head_a;
  logic head_b;
  logic next_a;
  logic next_b;
  logic x_a;
  logic x_b;
  logic d_a;
  logic d_b;
  logic r_a;
  logic r_b;
  logic queued_a;
  logic queued_b;
  logic [7:0] rank_a;
  logic [7:0] rank_b;
  logic lines_a;
  logic lines_b;

  always_comb begin
    rank_a  = '0;
    rank_b  = '0;
    lines_a = 1'b1;
    lines_b = 1'b1;
    for (int slot = 0; slot < RING; slot++) begin
      slot_rank[slot]  = ((8'(slot) + 8'(RING) - rd_ptr) % 8'(RING)) + 8'd1;
      slot_valid[slot] = slot_rank[slot] <= ring_count;
      ring_a[slot] = slot_valid[slot] && (ring[slot].op.tag == MARK_A);
      ring_b[slot] = slot_valid[slot] && (ring[slot].op.tag == MARK_B);
      if (ring_a[slot]) begin
        rank_a  = slot_rank[slot];
        lines_a = ring[slot].op.line == a_line_q;
      end
      if (ring_b[slot]) begin
        rank_b  = slot_rank[slot];
        lines_b = ring[slot].op.line == b_line_q;
      end
    end
  end

  assign head_a = head_valid && (head.op.tag == MARK_A);
  assign head_b = head_valid && (head.op.tag == MARK_B);
  assign next_a = next_valid && (next.op.tag == MARK_A);
  assign next_b = next_valid && (next.op.tag == MARK_B);
  assign x_a = x_valid && (x_op.tag == MARK_A);
  assign x_b = x_valid && (x_op.tag == MARK_B);
  assign d_a = d_valid && (d_op.tag == MARK_A);
  assign d_b = d_valid && (d_op.tag == MARK_B);
  assign r_a = r_valid && (r_op.tag == MARK_A);
  assign r_b = r_valid && (r_op.tag == MARK_B);
  assign queued_a = head_a || next_a || (ring_a != '0);
  assign queued_b = head_b || next_b || (ring_b != '0);

  // After an early issue the other pushes of its cycle wait a cycle in the ring with the head empty. The
  // early read is then in X.
  p_inv_queue :
  assert property (@(posedge clk) !rst_n || ((32'(ring_count) <= RING) && (32'(rd_ptr) < RING)
      && (32'(wr_ptr) < RING) && (32'(wr_ptr) == ((32'(rd_ptr) + 32'(ring_count)) % RING))
      && (head_valid || (ring_count == '0) || x_valid) && (head_valid || !next_valid)));
  p_inv_pool_ready :
  assert property (@(posedge clk) !rst_n || !pool_ready
      || ((9'(pool_reserved) + 9'(pool_used)) <= 9'(LLC_POOL_PLACES - LLC_POOL_OP_MAX)));
  p_inv_where_a :
  assert property (@(posedge clk) !rst_n || (($countones({head_a, next_a, ring_a, x_a, d_a, r_a}) <= 1)
      && (queued_a == (a_pushed_q && !a_issued_q)) && (!(x_a || d_a || r_a) || a_issued_q)
      && (!a_issued_q || a_pushed_q)
      && (!a_pushed_q || (lines_a && (!head_a || (head.op.line == a_line_q))
      && (!next_a || (next.op.line == a_line_q))
      && (!x_a || (x_op.line == a_line_q)) && (!d_a || (d_op.line == a_line_q))
      && (!r_a || (r_op.line == a_line_q))))));
  p_inv_where_b :
  assert property (@(posedge clk) !rst_n || (($countones({head_b, next_b, ring_b, x_b, d_b, r_b}) <= 1)
      && (queued_b == (b_pushed_q && !b_accessed_q)) && (!(x_b || d_b || r_b) || b_accessed_q)
      && (!b_accessed_q || b_pushed_q)
      && (!b_pushed_q || (lines_b && (!head_b || (head.op.line == b_line_q))
      && (!next_b || (next.op.line == b_line_q))
      && (!x_b || (x_op.line == b_line_q)) && (!d_b || (d_op.line == b_line_q))
      && (!r_b || (r_op.line == b_line_q))))));
  p_inv_a_ahead :
  assert property (@(posedge clk) !rst_n || !(queued_b && b_after_a_q && !a_issued_q)
      || (a_pushed_q && (head_a || (next_a && !head_b)
      || (!head_b && !next_b && (rank_a < rank_b)))));
  p_inv_a_done :
  assert property (@(posedge clk) !rst_n || !(b_accessed_q && b_after_a_q && (b_line_q == a_line_q))
      || (a_issued_q && !(x_a && may_write_back(x_op.kind)) && !(d_a && may_write_back(d_op.kind))
      && !(r_a && r_ram_pending)));
  p_inv_b_after_a :
  assert property (@(posedge clk) !rst_n || !b_after_a_q || (a_pushed_q && b_pushed_q));

  // WRITEBACK-BUFFER LINES
  // A write or merge issues with the line read for its own slot, a read that the port refused stays
  // asked for the same slot, and no line is loaded while a merge in X or D still reads its buffer. The
  // harness keeps the slot of each buffer's last read.
  localparam logic [1:0] LINE_IDLE = 2'd0;
  localparam logic [1:0] LINE_WAIT = 2'd1;
  localparam logic [1:0] LINE_HELD = 2'd2;

  function automatic logic reads_slot(input llc_op_e kind);
    reads_slot = (kind == LLC_OP_WRITE) || (kind == LLC_OP_MERGE);
  endfunction

  wb_slot_t [1:0] line_slot_q;
  logic refused_q;
  wb_slot_t refused_slot_q;
  logic [1:0][1:0] phase;
  logic merge_in_flight;

  assign phase[0] = line_phase[1:0];
  assign phase[1] = line_phase[3:2];
  assign merge_in_flight = (x_valid && (x_op.kind == LLC_OP_MERGE))
                           || (d_valid && (d_op.kind == LLC_OP_MERGE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= wb_rd_req && !wb_rd_grant;
    end
    refused_slot_q <= wb_rd_slot;
    if (wb_rd_req && wb_rd_grant) begin
      line_slot_q[line_rd_buffer] <= wb_rd_slot;
    end
  end

  p_line_own_slot :
  assert property (@(posedge clk) !rst_n || !(issue && reads_slot(pick.op.kind))
      || ((phase[head_line] == LINE_HELD) && (line_slot_q[head_line] == pick.op.slot)));
  p_line_request_held :
  assert property (@(posedge clk) !rst_n || !refused_q || (wb_rd_req && (wb_rd_slot == refused_slot_q)));
  p_line_kept_for_merge :
  assert property (@(posedge clk) !rst_n || !merge_in_flight
      || ((phase[0] != LINE_WAIT) && (phase[1] != LINE_WAIT)));

  // The registered choice of the head's slot is high exactly while the head waits for a read, and each
  // buffer that is not idle holds or loads the line of the head or of the op behind it.
  p_inv_head_wants :
  assert property (@(posedge clk) !rst_n
      || (head_wants == (head_valid && reads_slot(head.op.kind) && (phase[head_line] == LINE_IDLE))));

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_line
    p_inv_line :
    assert property (@(posedge clk) !rst_n || (phase[buffer] == LINE_IDLE)
        || (((phase[buffer] == LINE_WAIT) || (phase[buffer] == LINE_HELD)) && ((head_line == 1'(buffer))
        ? (head_valid && reads_slot(head.op.kind) && (line_slot_q[buffer] == head.op.slot))
        : (next_valid && reads_slot(next.op.kind) && (line_slot_q[buffer] == next.op.slot)))));
  end

  // COVER
  logic a_wrote_back_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_wrote_back_q <= 1'b0;
    end else if (access_a && r_ram_write) begin
      a_wrote_back_q <= 1'b1;
    end
  end

  c_way_order :
  cover property (@(posedge clk) rst_n && access_b && b_after_a_q && (b_line_q == a_line_q)
      && a_issued_q);
  c_way_after_write_back :
  cover property (@(posedge clk) rst_n && access_b && b_after_a_q && (b_line_q == a_line_q)
      && a_wrote_back_q);

  // a write issued in the cycle after another, from a line read while it waited behind the head
  logic [1:0] read_ahead_q;
  logic write_issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_issued_q <= 1'b0;
    end else begin
      write_issued_q <= issue && (pick.op.kind == LLC_OP_WRITE);
    end
    if (wb_rd_req && wb_rd_grant) begin
      read_ahead_q[line_rd_buffer] <= (line_rd_buffer != head_line);
    end
  end

  c_write_read_ahead :
  cover property (@(posedge clk) rst_n && issue && (pick.op.kind == LLC_OP_WRITE) && read_ahead_q[head_line]
      && write_issued_q);

endmodule
