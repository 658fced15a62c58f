// Assertions on the LLC data unit.
module rwz_llc_data_chk
  import rwz_pkg::*;
#(
    parameter int unsigned HOLD_PORTS = 3,
    parameter int unsigned PUSH_PORTS = LLC_POOL_OP_MAX + 2
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input llc_pool_cnt_t  [ SUBARRAYS-1:0]                      pipe_llc_pool_take_a,
    input logic           [ SUBARRAYS-1:0]                      llc_pipe_pool_ready,
    input logic           [HOLD_PORTS-1:0]                      pipe_llc_hold_valid_s3,
    input llc_data_hold_t [HOLD_PORTS-1:0]                      pipe_llc_hold_s3,
    input llc_pool_cnt_t  [ SUBARRAYS-1:0]                      pipe_llc_pool_give_s4,
    input logic           [ SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_valid_s4,
    input logic                                                 trk_llc_join_valid,
    input llc_data_join_t                                       trk_llc_join,
    input logic           [ SUBARRAYS-1:0]                      llc_trk_rd_done_valid,
    input llc_data_done_t [ SUBARRAYS-1:0]                      llc_trk_rd_done,
    input logic           [ SUBARRAYS-1:0]                      llc_trk_wr_done_valid,
    input llc_data_done_t [ SUBARRAYS-1:0]                      llc_trk_wr_done,
    input logic                                                 mem_llc_r_valid,
    input llc_r_beat_t                                          mem_llc_r,
    input logic                                                 llc_mem_r_ready,
    input logic                                                 llc_mem_ldb_valid,
    input llc_ldb_wr_t                                          llc_mem_ldb,
    input logic                                                 mem_llc_ldb_ready,
    input logic                                                 llc_mem_wb_rd_valid,
    input wb_slot_t                                             llc_mem_wb_rd_slot,
    input logic                                                 mem_llc_wb_rd_ready,
    input logic                                                 llc_mem_wb_wr_valid,
    input llc_wb_wr_t                                           llc_mem_wb_wr,
    input logic                                                 mem_llc_wb_wr_ready,

    // internal, one element per sub-array
    input logic          [SUBARRAYS-1:0][PUSH_PORTS-1:0] push_valid,
    input llc_queue_op_t [SUBARRAYS-1:0][PUSH_PORTS-1:0] push,
    input logic          [SUBARRAYS-1:0][           7:0] pool_reserved,
    input logic          [SUBARRAYS-1:0][           7:0] pool_used,
    input logic          [SUBARRAYS-1:0][           7:0] queue_count,
    input logic          [SUBARRAYS-1:0]                 issue,
    input llc_queue_op_t [SUBARRAYS-1:0]                 head,
    input logic          [SUBARRAYS-1:0]                 x_valid,
    input llc_data_op_t  [SUBARRAYS-1:0]                 x_op,
    input logic          [SUBARRAYS-1:0]                 d_valid,
    input logic          [SUBARRAYS-1:0]                 d_advance,
    input llc_data_op_t  [SUBARRAYS-1:0]                 d_op,
    input logic          [SUBARRAYS-1:0]                 r_valid,
    input llc_data_op_t  [SUBARRAYS-1:0]                 r_op,
    input logic          [SUBARRAYS-1:0]                 r_ram_pending,
    input logic          [SUBARRAYS-1:0]                 r_ram_write,
    input logic          [SUBARRAYS-1:0]                 wb_rd_grant,

    // internal, fill buffer
    input logic     [LLC_FILL_SLOTS-1:0] fill_busy,
    input logic     [LLC_FILL_SLOTS-1:0] fill_full,
    input logic     [LLC_FILL_SLOTS-1:0] fill_freed,
    input logic                          fill_take,
    input logic                          fill_done_valid,
    input trk_idx_t                      fill_done_entry
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire  checks_on = rst_n && reset_seen;

  // Data and payloads beyond the ones checked here are the testbench's.
  logic unused_payload;

  assign unused_payload = ^{llc_mem_ldb, llc_mem_wb_wr, mem_llc_r, trk_llc_join.slot};

  function automatic logic may_write_back(input llc_op_e kind);
    may_write_back = (kind == LLC_OP_HIT_READ) || (kind == LLC_OP_MERGE);
  endfunction

  function automatic logic is_read(input llc_op_e kind);
    is_read = (kind == LLC_OP_HIT_READ) || (kind == LLC_OP_VICTIM_READ) || (kind == LLC_OP_MERGE);
  endfunction

  function automatic logic reads_slot(input llc_op_e kind);
    reads_slot = (kind == LLC_OP_WRITE) || (kind == LLC_OP_MERGE);
  endfunction

  // Assertions are disabled by the asynchronous reset, which the linter reports as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // PORT HANDSHAKES
  ldb_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      llc_mem_ldb_valid && !mem_llc_ldb_ready |=> llc_mem_ldb_valid && $stable(
      llc_mem_ldb
  ));
  wb_wr_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      llc_mem_wb_wr_valid && !mem_llc_wb_wr_ready |=> llc_mem_wb_wr_valid && $stable(
      llc_mem_wb_wr
  ));
  wb_rd_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      llc_mem_wb_rd_valid && !mem_llc_wb_rd_ready |=> llc_mem_wb_rd_valid && $stable(
      llc_mem_wb_rd_slot
  ));

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    logic [3:0] s4_pushes;

    assign s4_pushes = 4'($countones(pipe_llc_push_valid_s4[sub]));

    // POOL
    pool_take_with_room :
    assert property (@(posedge clk) disable iff (!checks_on)
        (pipe_llc_pool_take_a[sub] != '0) |-> llc_pipe_pool_ready[sub]);
    pool_take_bound :
    assert property (@(posedge clk) disable iff (!checks_on)
        pipe_llc_pool_take_a[sub] <= LLC_POOL_CNT_W'(LLC_POOL_OP_MAX));
    pool_push_reserved :
    assert property (@(posedge clk) disable iff (!checks_on)
        s4_pushes <= 4'(pipe_llc_pool_give_s4[sub]));
    pool_give_taken :
    assert property (@(posedge clk) disable iff (!checks_on)
        8'(pipe_llc_pool_give_s4[sub]) <= pool_reserved[sub]);
    pool_ready_room :
    assert property (@(posedge clk) disable iff (!checks_on)
        llc_pipe_pool_ready[sub] |-> (9'(pool_reserved[sub]) + 9'(pool_used[sub]))
        <= 9'(LLC_POOL_PLACES - LLC_POOL_OP_MAX));
    pool_no_overflow :
    assert property (@(posedge clk) disable iff (!checks_on)
        (9'(pool_reserved[sub]) + 9'(pool_used[sub])) <= 9'(LLC_POOL_PLACES));

    // QUEUE
    queue_no_overflow :
    assert property (@(posedge clk) disable iff (!checks_on)
        32'(queue_count[sub]) <= LLC_QUEUE_DEPTH);
    // an empty queue issues only the first push of its cycle
    queue_no_pop_empty :
    assert property (@(posedge clk) disable iff (!checks_on)
        issue[sub] |-> (queue_count[sub] != '0) || push_valid[sub][0]);

    // READ STAGES
    // A read at the macros always finds D empty or moving on, since the macros' output is gone after the
    // next read.
    read_enters_free_d :
    assert property (@(posedge clk) disable iff (!checks_on)
        x_valid[sub] |-> !d_valid[sub] || d_advance[sub]);

    // ORDER ON A LINE
    // An op reaches the array only while no older op of its line in X, D or R may still write it back.
    issue_after_write_back_x :
    assert property (@(posedge clk) disable iff (!checks_on)
        issue[sub] && x_valid[sub] && may_write_back(
        x_op[sub].kind
    ) |-> x_op[sub].line != head[sub].op.line);
    issue_after_write_back_d :
    assert property (@(posedge clk) disable iff (!checks_on)
        issue[sub] && d_valid[sub] && may_write_back(
        d_op[sub].kind
    ) |-> d_op[sub].line != head[sub].op.line);
    issue_after_write_back_r :
    assert property (@(posedge clk) disable iff (!checks_on)
        issue[sub] && r_valid[sub] && r_ram_pending[sub] |-> r_op[sub].line != head[sub].op.line);

    // a victim read never scrubs, and only a hit read or a merge writes back
    no_victim_scrub :
    assert property (@(posedge clk) disable iff (!checks_on)
        r_ram_write[sub] |-> r_valid[sub] && may_write_back(
        r_op[sub].kind
    ));

    // Ops leave each queue in push order. The model keeps every pushed op and each pop must be the
    // oldest one of its line, and the oldest of all. The pushes of a cycle join the model before its pop,
    // since an empty queue may issue its first push at once. The pop is compared with === because a
    // field that its kind leaves unused (the slot of a read join) can hold an unknown value in a
    // four-state run.
    llc_queue_op_t pushed[$];

    always_ff @(posedge clk) begin
      if (!checks_on) begin
        pushed.delete();
      end else begin
        for (int port = 0; port < PUSH_PORTS; port++) begin
          if (push_valid[sub][port]) begin
            pushed.push_back(push[sub][port]);
          end
        end
        if (issue[sub]) begin
          pop_in_push_order :
          assert (pushed.size() != 0 && pushed[0].op === head[sub].op)
          else $error("sub-array %0d popped an op out of push order", sub);
          if (pushed.size() != 0) begin
            void'(pushed.pop_front());
          end
        end
      end
    end

    // ACCESS ORDER ON A WAY
    // With ops popped in push order, the count of earlier pops numbers each op in push order. The number
    // and line follow a read through X, D and R, and every access of a line, issue or write-back, must
    // carry a number no lower than the last access of that line.
    longint unsigned issued_q;
    longint unsigned x_seq_q;
    longint unsigned d_seq_q;
    longint unsigned r_seq_q;
    llc_line_idx_t x_line_q;
    llc_line_idx_t d_line_q;
    llc_line_idx_t r_line_q;
    longint unsigned last_seq_q[LLC_LINES_PER_SUBARRAY];
    logic access_valid;
    longint unsigned access_seq;
    llc_line_idx_t access_line;

    assign access_valid = issue[sub] || r_ram_write[sub];
    assign access_seq = r_ram_write[sub] ? r_seq_q : issued_q;
    assign access_line = r_ram_write[sub] ? r_op[sub].line : head[sub].op.line;

    always_ff @(posedge clk) begin
      if (!checks_on) begin
        issued_q <= 0;
        for (int line = 0; line < LLC_LINES_PER_SUBARRAY; line++) begin
          last_seq_q[line] <= 0;
        end
      end else begin
        if (issue[sub]) begin
          issued_q <= issued_q + 1;
        end
        if (access_valid) begin
          last_seq_q[access_line] <= access_seq;
        end
      end
      if (issue[sub] && is_read(head[sub].op.kind)) begin
        x_seq_q  <= issued_q;
        x_line_q <= head[sub].op.line;
      end
      if (x_valid[sub]) begin
        d_seq_q  <= x_seq_q;
        d_line_q <= x_line_q;
      end
      if (d_advance[sub]) begin
        r_seq_q  <= d_seq_q;
        r_line_q <= d_line_q;
      end
    end

    a_way_order :
    assert property (@(posedge clk) disable iff (!checks_on)
        access_valid |-> access_seq >= last_seq_q[access_line]);
    a_write_back_line :
    assert property (@(posedge clk) disable iff (!checks_on) r_ram_write[sub] |-> r_op[sub].line == r_line_q);

    // WRITEBACK-BUFFER LINES
    // A lane reads the slots of its writes and merges in queue order, at most two ahead of their issue,
    // and each issues with the line read for its own slot. No slot is read while a merge in X or D still
    // needs its line.
    wb_slot_t line_slots[$];

    always_ff @(posedge clk) begin
      if (!checks_on) begin
        line_slots.delete();
      end else begin
        if (issue[sub] && reads_slot(head[sub].op.kind)) begin
          line_of_own_slot :
          assert (line_slots.size() != 0 && line_slots[0] == head[sub].op.slot)
          else $error("sub-array %0d issued a write or merge without the line of its slot", sub);
          if (line_slots.size() != 0) begin
            void'(line_slots.pop_front());
          end
        end
        if (wb_rd_grant[sub]) begin
          line_slots.push_back(llc_mem_wb_rd_slot);
        end
        lines_ahead_bound :
        assert (line_slots.size() <= 2)
        else $error("sub-array %0d read more than two lines ahead", sub);
      end
    end

    line_kept_for_merge :
    assert property (@(posedge clk) disable iff (!checks_on)
        wb_rd_grant[sub] |-> !(x_valid[sub] && (x_op[sub].kind == LLC_OP_MERGE))
        && !(d_valid[sub] && (d_op[sub].kind == LLC_OP_MERGE)));
  end

  // ENTRY PLACES
  // A place is taken once in S3 and given back by its join or its fill. A new place of the entry waits
  // until the op of the previous one is done.
  trk_vec_t held_q;
  trk_vec_t queued_q;
  trk_vec_t held_set;
  trk_vec_t held_clear;
  trk_vec_t queued_set;
  trk_vec_t queued_clear;

  always_comb begin
    held_set = '0;
    held_clear = '0;
    queued_set = '0;
    queued_clear = '0;
    for (int port = 0; port < HOLD_PORTS; port++) begin
      if (pipe_llc_hold_valid_s3[port]) begin
        held_set[pipe_llc_hold_s3[port].entry] = 1'b1;
      end
    end
    if (trk_llc_join_valid) begin
      held_clear[trk_llc_join.entry] = 1'b1;
      queued_set[trk_llc_join.entry] = (trk_llc_join.kind != LLC_JOIN_CANCEL);
    end
    if (fill_done_valid) begin
      held_clear[fill_done_entry] = 1'b1;
      queued_set[fill_done_entry] = 1'b1;
    end
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (llc_trk_rd_done_valid[sub] && !llc_trk_rd_done[sub].pool) begin
        queued_clear[llc_trk_rd_done[sub].entry] = 1'b1;
      end
      if (llc_trk_wr_done_valid[sub] && !llc_trk_wr_done[sub].pool) begin
        queued_clear[llc_trk_wr_done[sub].entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      queued_q <= '0;
    end else begin
      held_q   <= (held_q & ~held_clear) | held_set;
      queued_q <= (queued_q & ~queued_clear) | queued_set;
    end
  end

  place_taken_once :
  assert property (@(posedge clk) disable iff (!checks_on) (held_set & (held_q | queued_q)) == '0);
  place_joined_when_held :
  assert property (@(posedge clk) disable iff (!checks_on) (held_clear & ~held_q) == '0);
  // A join or fill goes to the set and way that the entry's S3 placed.
  set_idx_t place_set_q[TRK_ENTRIES];
  llc_way_idx_t place_way_q[TRK_ENTRIES];

  always_ff @(posedge clk) begin
    for (int port = 0; port < HOLD_PORTS; port++) begin
      if (pipe_llc_hold_valid_s3[port]) begin
        place_set_q[pipe_llc_hold_s3[port].entry] <= pipe_llc_hold_s3[port].set;
        place_way_q[pipe_llc_hold_s3[port].entry] <= pipe_llc_hold_s3[port].way;
      end
    end
  end

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_place
    for (genvar port = LLC_POOL_OP_MAX; port < PUSH_PORTS; port++) begin : g_later
      trk_idx_t entry;

      assign entry = push[sub][port].op.entry;

      later_at_place :
      assert property (@(posedge clk) disable iff (!checks_on)
          push_valid[sub][port] |-> (place_set_q[entry][0] == 1'(sub))
          && (push[sub][port].op.line == {place_set_q[entry][SET_W-1:1], place_way_q[entry]}));
    end
  end

  place_one_hold_a_cycle :
  assert property (@(posedge clk) disable iff (!checks_on) $countones(
      held_set
  ) == $countones(
      pipe_llc_hold_valid_s3
  ));

  // FILL BUFFER
  // A first beat is kept for its entry and a last beat takes a line slot, so R is held only at a last
  // beat while every slot is taken.
  trk_vec_t first_seen_q;
  logic take_first;
  logic take_last;

  assign take_first = fill_take && !mem_llc_r.beat;
  assign take_last  = fill_take && mem_llc_r.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q <= '0;
    end else begin
      if (take_last) begin
        first_seen_q[mem_llc_r.entry] <= 1'b0;
      end
      if (take_first) begin
        first_seen_q[mem_llc_r.entry] <= 1'b1;
      end
    end
  end

  fill_first_beat_once :
  assert property (@(posedge clk) disable iff (!checks_on) take_first |-> !first_seen_q[mem_llc_r.entry]);
  fill_last_after_first :
  assert property (@(posedge clk) disable iff (!checks_on) take_last |-> first_seen_q[mem_llc_r.entry]);
  fill_slot_when_free :
  assert property (@(posedge clk) disable iff (!checks_on) take_last |-> fill_busy != '1);
  fill_free_only_full :
  assert property (@(posedge clk) disable iff (!checks_on) (fill_freed & ~fill_full) == '0);
  fill_full_is_busy :
  assert property (@(posedge clk) disable iff (!checks_on) (fill_full & ~fill_busy) == '0);
  r_held_only_full :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_llc_r_valid && !llc_mem_r_ready |-> (fill_busy == '1) && mem_llc_r.beat);

  /* verilator lint_on SYNCASYNCNET */

endmodule
