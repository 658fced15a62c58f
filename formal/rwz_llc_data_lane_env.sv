// Proof environment of one LLC data sub-array, with the units around it as assumptions.
module rwz_llc_data_lane_env
  import rwz_pkg::*;
(
    input logic clk,

    // PIPELINE AND TRACKER
    input llc_pool_cnt_t                  pool_take_a,
    input llc_pool_cnt_t                  pool_give_s4,
    input logic          [LLC_POOL_OP_MAX+1:0] push_valid,
    input llc_queue_op_t [LLC_POOL_OP_MAX+1:0] push,

    // FILL BUFFER AND SHARED PORTS
    input beat_t         [BEATS_PER_LINE-1:0] fill_rd_data,
    input logic                               wb_rd_grant,
    input beat_t         [BEATS_PER_LINE-1:0] wb_rd_data,
    input line_strb_t                         wb_rd_strb,
    input logic                               wb_wr_grant,
    input logic                               ldb_wr_grant,
    input logic                               inj_armed,
    input llc_codeword_t                      inj_mask
);

  localparam int unsigned PUSH_PORTS = LLC_POOL_OP_MAX + 2;
  localparam tag_t MARK_A = tag_t'(1);
  localparam tag_t MARK_B = tag_t'(2);
  localparam int unsigned OUTSTANDING_W = $clog2(LLC_POOL_PLACES + 1) + 1;
  localparam int unsigned LATER_W = $clog2(TRK_ENTRIES + 1) + 1;

  // The proof script cuts the read data of the data and check arrays and the flags of the line decoder, so
  // any read may find corrected or uncorrectable words and a hit read may scrub. Data values are not
  // followed, only the order of the accesses.

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // SUB-ARRAY
  logic           pool_ready;
  llc_fill_slot_t fill_rd_slot;
  logic           fill_free_valid;
  logic           wb_rd_req;
  wb_slot_t       wb_rd_slot;
  logic           wb_wr_valid;
  llc_wb_wr_t     wb_wr;
  logic           ldb_wr_valid;
  llc_ldb_wr_t    ldb_wr;
  logic           ram_write;
  logic           rd_done_valid;
  llc_data_done_t rd_done;
  logic           wr_done_valid;
  llc_data_done_t wr_done;
  logic           err_valid;
  llc_data_err_t  err;

  rwz_llc_data_lane #(
      .SUBARRAY  (1'b0),
      .PUSH_PORTS(PUSH_PORTS)
  ) u_lane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_llc_pool_take_a (pool_take_a),
      .pipe_llc_pool_give_s4(pool_give_s4),
      .llc_pipe_pool_ready  (pool_ready),
      .push_valid           (push_valid),
      .push                 (push),
      .fill_rd_slot         (fill_rd_slot),
      .fill_rd_data         (fill_rd_data),
      .fill_free_valid      (fill_free_valid),
      .wb_rd_req            (wb_rd_req),
      .wb_rd_slot           (wb_rd_slot),
      .wb_rd_grant          (wb_rd_grant),
      .wb_rd_data           (wb_rd_data),
      .wb_rd_strb           (wb_rd_strb),
      .wb_wr_valid          (wb_wr_valid),
      .wb_wr                (wb_wr),
      .wb_wr_grant          (wb_wr_grant),
      .ldb_wr_valid         (ldb_wr_valid),
      .ldb_wr               (ldb_wr),
      .ldb_wr_grant         (ldb_wr_grant),
      .inj_armed            (inj_armed),
      .inj_mask             (inj_mask),
      .ram_write            (ram_write),
      .rd_done_valid        (rd_done_valid),
      .rd_done              (rd_done),
      .wr_done_valid        (wr_done_valid),
      .wr_done              (wr_done),
      .err_valid            (err_valid),
      .err                  (err)
  );

  // SHARED PORTS
  // A shared port grants only a lane that asks, and may hold any lane back.
  a_grants :
  assume property (@(posedge clk) (!wb_rd_grant || wb_rd_req) && (!wb_wr_grant || wb_wr_valid)
      && (!ldb_wr_grant || ldb_wr_valid));

  // POOL
  // Stage A takes places only while the pool has room. S4 gives back no more than was taken in earlier
  // cycles and pushes no more pool ops than it gives, from port 0 up.
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [PUSH_PORTS-1:0] pool_push;
  logic [PUSH_PORTS-1:0] later_push;

  always_comb begin
    for (int port = 0; port < PUSH_PORTS; port++) begin
      pool_push[port]  = push_valid[port] && (port < LLC_POOL_OP_MAX);
      later_push[port] = push_valid[port] && (port >= LLC_POOL_OP_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(pool_take_a) - OUTSTANDING_W'(pool_give_s4);
    end
  end

  a_take_bound :
  assume property (@(posedge clk) pool_take_a <= LLC_POOL_CNT_W'(LLC_POOL_OP_MAX));
  a_take_with_room :
  assume property (@(posedge clk) !rst_n || (pool_take_a == '0) || pool_ready);
  a_give_taken :
  assume property (@(posedge clk) OUTSTANDING_W'(pool_give_s4) <= outstanding_q);
  a_push_given :
  assume property (@(posedge clk) LLC_POOL_CNT_W'($countones(pool_push)) <= pool_give_s4);
  a_push_first_port :
  assume property (@(posedge clk) !push_valid[1] || push_valid[0]);

  // The S4 ports carry pool ops, the join and fill ports an entry's own.
  for (genvar port = 0; port < PUSH_PORTS; port++) begin : g_port
    a_pool_flag :
    assume property (@(posedge clk) push[port].pool == (port < LLC_POOL_OP_MAX));
  end

  // S4 pushes hit reads, victim reads and writes, the join a hit read, write or merge, and the fill
  // port fills.
  a_op_kinds :
  assume property (@(posedge clk) (!push_valid[0] || (push[0].op.kind inside {LLC_OP_HIT_READ,
      LLC_OP_VICTIM_READ, LLC_OP_WRITE})) && (!push_valid[1] || (push[1].op.kind inside {LLC_OP_HIT_READ,
      LLC_OP_WRITE})) && (!push_valid[2] || (push[2].op.kind inside {LLC_OP_HIT_READ, LLC_OP_WRITE,
      LLC_OP_MERGE})) && (!push_valid[3] || (push[3].op.kind == LLC_OP_FILL)));

  // LATER OPS
  // Each tracker entry has one later op at most in the data unit, from its join or fill until the op is
  // done, so no more than TRK_ENTRIES of them are in the sub-array at once.
  logic [LATER_W-1:0] later_q;
  logic [LATER_W-1:0] later_next;
  logic [1:0] later_done;

  assign later_done = 2'(rd_done_valid && !rd_done.pool) + 2'(wr_done_valid && !wr_done.pool);
  assign later_next = later_q + LATER_W'($countones(later_push)) - LATER_W'(later_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      later_q <= '0;
    end else begin
      later_q <= later_next;
    end
  end

  a_later_places :
  assume property (@(posedge clk) !rst_n
      || ((later_q + LATER_W'($countones(later_push))) <= LATER_W'(TRK_ENTRIES)));

  // MARKERS
  // One op at most carries each marker, so the properties can follow it.
  logic [PUSH_PORTS-1:0] mark_a;
  logic [PUSH_PORTS-1:0] mark_b;
  logic mark_a_used_q;
  logic mark_b_used_q;

  always_comb begin
    for (int port = 0; port < PUSH_PORTS; port++) begin
      mark_a[port] = push_valid[port] && (push[port].op.tag == MARK_A);
      mark_b[port] = push_valid[port] && (push[port].op.tag == MARK_B);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_a_used_q <= 1'b0;
      mark_b_used_q <= 1'b0;
    end else begin
      mark_a_used_q <= mark_a_used_q || (mark_a != '0);
      mark_b_used_q <= mark_b_used_q || (mark_b != '0);
    end
  end

  a_mark_a_once :
  assume property (@(posedge clk) ($countones(mark_a) <= 1) && !(mark_a_used_q && (mark_a != '0)));
  a_mark_b_once :
  assume property (@(posedge clk) ($countones(mark_b) <= 1) && !(mark_b_used_q && (mark_b != '0)));

  // STRENGTHENING INVARIANTS
  // The pool counts the places that this environment has handed out, and every later op counted here is
  // in the queue, in a read stage or in a completion register.
  localparam int unsigned RING = LLC_QUEUE_DEPTH - 1;

  logic [7:0] queued_pool;
  logic [7:0] queued_later;
  logic [7:0] flight_later;

  always_comb begin
    queued_pool  = 8'(u_lane.u_queue.head_valid_q && u_lane.u_queue.head_q.pool)
                   + 8'(u_lane.u_queue.next_valid_q && u_lane.u_queue.next_q.pool);
    queued_later = 8'(u_lane.u_queue.head_valid_q && !u_lane.u_queue.head_q.pool)
                   + 8'(u_lane.u_queue.next_valid_q && !u_lane.u_queue.next_q.pool);
    for (int slot = 0; slot < RING; slot++) begin
      if (((slot + RING - 32'(u_lane.u_queue.rd_ptr_q)) % RING) < 32'(u_lane.u_queue.ring_count_q)) begin
        queued_pool  = queued_pool + 8'(u_lane.u_queue.data_q[slot].pool);
        queued_later = queued_later + 8'(!u_lane.u_queue.data_q[slot].pool);
      end
    end
    flight_later = 8'(u_lane.x_valid_q && !u_lane.x_op_q.pool) + 8'(u_lane.d_valid_q && !u_lane.d_op_q.pool)
                   + 8'(u_lane.r_valid_q && !u_lane.r_op_q.pool)
                   + 8'(u_lane.rd_done_valid_q && !u_lane.rd_done_q.pool)
                   + 8'(u_lane.wr_done_valid_q && !u_lane.wr_done_q.pool);
  end

  p_inv_marks :
  assert property (@(posedge clk) !rst_n || ((mark_a_used_q == u_lane.u_prop.a_pushed_q)
      && (mark_b_used_q == u_lane.u_prop.b_pushed_q)));
  p_inv_reserved :
  assert property (@(posedge clk) !rst_n || (outstanding_q == OUTSTANDING_W'(u_lane.pool_reserved_q)));
  p_inv_used :
  assert property (@(posedge clk) !rst_n || (queued_pool == 8'(u_lane.pool_used_q)));
  p_inv_later :
  assert property (@(posedge clk) !rst_n || ((8'(later_q) == (queued_later + flight_later))
      && (later_q <= LATER_W'(TRK_ENTRIES))));

  // unused outputs
  logic unused_outputs;

  assign unused_outputs = ^{fill_rd_slot, fill_free_valid, wb_rd_slot, wb_wr, ldb_wr, ram_write, err_valid,
                            err, rd_done.kind, rd_done.entry, rd_done.slot, rd_done.line, rd_done.err,
                            wr_done.kind, wr_done.entry, wr_done.slot, wr_done.line, wr_done.err};

endmodule
