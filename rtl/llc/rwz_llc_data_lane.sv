// Queue, arrays and check of one LLC data sub-array.
module rwz_llc_data_lane
  import rwz_pkg::*;
#(
    parameter logic SUBARRAY = 1'b0,
    parameter int unsigned PUSH_PORTS = LLC_POOL_OP_MAX + 2
) (
    input logic clk,
    input logic rst_n,

    // POOL
    input  llc_pool_cnt_t pipe_llc_pool_take_a,
    input  llc_pool_cnt_t pipe_llc_pool_give_s4,
    output logic          llc_pipe_pool_ready,

    // QUEUE PUSHES
    input logic          [PUSH_PORTS-1:0] push_valid,
    input llc_queue_op_t [PUSH_PORTS-1:0] push,

    // FILL BUFFER
    output llc_fill_slot_t                      fill_rd_slot,
    input  beat_t          [BEATS_PER_LINE-1:0] fill_rd_data,
    output logic                                fill_free_valid,

    // WRITEBACK BUFFER READ
    output logic                            wb_rd_req,
    output wb_slot_t                        wb_rd_slot,
    input  logic                            wb_rd_grant,
    input  beat_t      [BEATS_PER_LINE-1:0] wb_rd_data,   // LLC_WB_RD_LATENCY after the grant
    input  line_strb_t                      wb_rd_strb,

    // WRITEBACK BUFFER WRITE
    output logic       wb_wr_valid,
    output llc_wb_wr_t wb_wr,
    input  logic       wb_wr_grant,

    // LINE-DATA SLOT WRITE
    output logic        ldb_wr_valid,
    output llc_ldb_wr_t ldb_wr,
    input  logic        ldb_wr_grant,

    // ECC INJECTION
    input  logic          inj_armed,
    input  llc_codeword_t inj_mask,
    output logic          ram_write,

    // COMPLETION AND ERRORS
    output logic           rd_done_valid,
    output llc_data_done_t rd_done,
    output logic           wr_done_valid,
    output llc_data_done_t wr_done,
    output logic           err_valid,
    output llc_data_err_t  err
);

  localparam int unsigned POOL_W = $clog2(LLC_POOL_PLACES + 1);
  localparam int unsigned QUEUE_CNT_W = $clog2(LLC_QUEUE_DEPTH + 1);
  localparam int unsigned PUSH_CNT_W = $clog2(PUSH_PORTS + 1);
  localparam int unsigned RAM_READ_LATENCY = 2;
  localparam int unsigned LINE_BUFFERS = 2;

  typedef enum logic [1:0] {
    LINE_IDLE = 2'd0,
    LINE_WAIT = 2'd1,  // read accepted, line on the port
    LINE_HELD = 2'd2
  } line_phase_e;

  typedef beat_t [BEATS_PER_LINE-1:0] line_t;

  typedef struct packed {
    llc_data_op_t op;
    logic         pool;
  } flight_op_t;

  // POOL
  logic [POOL_W-1:0] pool_reserved_q;
  logic [POOL_W-1:0] pool_used_q;
  logic [POOL_W-1:0] pool_reserved_next;
  logic [POOL_W-1:0] pool_used_next;
  logic [PUSH_CNT_W-1:0] pool_pushes;
  logic pool_ready_q;

  // QUEUE HEAD
  logic head_valid;
  llc_queue_op_t head;
  llc_op_e head_kind;
  logic head_is_read;
  logic queue_early;
  logic early_valid;
  logic early_pop;
  logic pick_valid;  // head, or a read pushed into the empty queue
  llc_queue_op_t pick;
  llc_op_e pick_kind;
  logic pick_is_read;
  logic pick_ready;
  logic pick_hazard;
  logic hazard_d;  // line in D may still be written back
  logic hazard_r;
  logic issue;
  logic issue_read;
  logic issue_write;
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic pop;

  // WRITEBACK-BUFFER LINES
  logic next_valid;  // op behind the head
  llc_queue_op_t next;
  logic enter_valid;
  llc_queue_op_t enter;
  logic head_line_q;  // line buffer of the head, the other one is the next op's
  logic next_line;
  line_phase_e line_phase_q[LINE_BUFFERS];
  line_t line_data_q[LINE_BUFFERS];
  line_strb_t line_strb_q[LINE_BUFFERS];
  logic head_wants_q;
  logic head_wants_next;
  logic next_wants;
  logic line_grant;
  logic merge_busy;
  logic line_rd_buffer;
  line_t merge_data;
  line_strb_t merge_strb;

  // ARRAYS
  logic ram_en;
  logic ram_wr;
  logic inj_applied;
  llc_line_idx_t ram_addr;
  line_t ram_wr_data;
  llc_check_t ram_wr_check;
  line_t ram_rd_data;
  llc_check_t ram_rd_check;
  line_t enc_data;
  llc_word_vec_t enc_poison;
  llc_check_t enc_check;

  // X STAGE
  logic x_valid_q;  // read at the macros
  flight_op_t x_op_q;
  logic x_line_buffer_q;  // of a merge
  logic hazard_x;
  logic read_free;

  // D STAGE
  logic d_valid_q;
  flight_op_t d_op_q;
  logic d_line_buffer_q;
  logic d_advance;
  logic d_free;
  line_t dec_data;
  llc_check_t dec_check;
  llc_word_vec_t dec_corrected;
  llc_word_vec_t dec_uncorrectable;
  logic dec_any_uncorrectable;
  logic [LLC_WORDS-1:0][LLC_WORD_ECC_W-1:0] dec_syndrome;
  line_t merged_data;
  llc_word_vec_t full_words;

  // R STAGE
  logic r_valid_q;
  flight_op_t r_op_q;
  line_t r_data_q;
  llc_check_t r_check_q;
  llc_word_vec_t r_poison_q;
  logic r_err_q;
  logic r_scrub_q;  // corrected and nothing uncorrectable
  logic r_ram_pending_q;  // scrub or merge write still to go
  logic r_out_pending_q;  // line still to hand over
  logic r_first_q;
  llc_word_vec_t r_corrected_q;
  llc_word_vec_t r_uncorrectable_q;
  logic [LLC_WORDS-1:0][LLC_WORD_ECC_W-1:0] r_syndrome_q;
  logic [LLC_WORD_CNT_W-1:0] r_error_words;
  logic [LLC_WORD_ECC_W-1:0] r_first_syndrome;
  logic [LLC_WAY_W-1:0] r_first_word;
  logic r_skip;
  logic r_ram_write;
  logic r_out_done;
  logic r_complete;

  // COMPLETION
  logic rd_done_valid_q;
  llc_data_done_t rd_done_q;
  logic wr_done_valid_q;
  llc_data_done_t wr_done_q;
  logic err_valid_q;
  llc_data_err_t err_q;

  function automatic logic is_read(input llc_op_e kind);
    is_read = (kind == LLC_OP_HIT_READ) || (kind == LLC_OP_VICTIM_READ) || (kind == LLC_OP_MERGE);
  endfunction

  // a read in flight that may still write its line back
  function automatic logic may_write_back(input llc_op_e kind);
    may_write_back = (kind == LLC_OP_HIT_READ) || (kind == LLC_OP_MERGE);
  endfunction

  function automatic logic reads_slot(input llc_op_e kind);
    reads_slot = (kind == LLC_OP_WRITE) || (kind == LLC_OP_MERGE);
  endfunction

  // POOL ACCOUNTING
  // Stage A reserves places for what its op's S4 may push and S4 gives the reservation back as it pushes,
  // so the places held by pushed ops and by ops between A and S4 never pass the pool.
  always_comb begin
    pool_pushes = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      pool_pushes = pool_pushes + PUSH_CNT_W'(push_valid[port] && push[port].pool);
    end
  end

  assign pool_reserved_next = pool_reserved_q + POOL_W'(pipe_llc_pool_take_a)
                              - POOL_W'(pipe_llc_pool_give_s4);
  assign pool_used_next = pool_used_q + POOL_W'(pool_pushes) - POOL_W'(issue && pick.pool);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_reserved_q <= '0;
      pool_used_q     <= '0;
      pool_ready_q    <= 1'b0;
    end else begin
      pool_reserved_q <= pool_reserved_next;
      pool_used_q <= pool_used_next;
      pool_ready_q    <= ({1'b0, pool_reserved_next} + {1'b0, pool_used_next})
                         <= (POOL_W + 1)'(LLC_POOL_PLACES - LLC_POOL_OP_MAX);
    end
  end

  assign llc_pipe_pool_ready = pool_ready_q;

  // QUEUE
  rwz_llc_data_queue #(
      .DEPTH     (LLC_QUEUE_DEPTH),
      .PUSH_PORTS(PUSH_PORTS)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (push_valid),
      .push       (push),
      .head_valid (head_valid),
      .head       (head),
      .pop        (pop),
      .early_valid(queue_early),
      .early_pop  (early_pop),
      .next_valid (next_valid),
      .next       (next),
      .enter_valid(enter_valid),
      .enter      (enter),
      .count      (queue_count)
  );

  // unused outside the checker, and the fields of the next op that its slot read does not need
  logic unused_queue_count;
  logic unused_next;
  assign unused_queue_count = ^queue_count;
  assign unused_next = ^{next.pool, next.fill_slot, next.fill_err, enter.pool, enter.fill_slot, enter.fill_err,
                         enter.op.line, enter.op.tag, enter.op.entry, enter.op.slot};

  assign head_kind = head.op.kind;
  assign head_is_read = is_read(head_kind);

  // EARLY ISSUE
  // A hit or victim read that S4 pushes into an empty queue goes to the arrays in its push cycle, a cycle
  // ahead of the head register. The ops behind it and every op that reads a writeback slot first still
  // leave from the head.
  assign early_valid = queue_early && ((push[0].op.kind == LLC_OP_HIT_READ)
                                       || (push[0].op.kind == LLC_OP_VICTIM_READ));
  assign pick_valid = head_valid || early_valid;
  assign pick = head_valid ? head : push[0];
  assign pick_kind = pick.op.kind;
  assign pick_is_read = is_read(pick_kind);
  assign early_pop = issue && !head_valid;
  assign pop = issue && head_valid;

  // WRITEBACK-BUFFER LINES
  // A write or merge reads its slot into a line buffer before it issues. The head reads into its own
  // buffer, and once the head needs no read the op behind it reads into the other one, so writes in a
  // row issue from registers while the next line is read. A pop hands the second buffer to the new head.
  // A merge in X or D still reads its buffer, so no slot is read until it has left. The op behind a merge
  // at the head waits for that too, so a read that the port refused is never withdrawn.
  assign next_line = !head_line_q;
  assign merge_busy = (x_valid_q && (x_op_q.op.kind == LLC_OP_MERGE))
                      || (d_valid_q && (d_op_q.op.kind == LLC_OP_MERGE));
  assign next_wants = next_valid && reads_slot(next.op.kind) && (line_phase_q[next_line] == LINE_IDLE)
                      && !(head_valid && (head_kind == LLC_OP_MERGE));
  assign wb_rd_req = !merge_busy && (head_wants_q || next_wants);
  assign wb_rd_slot = head_wants_q ? head.op.slot : next.op.slot;
  assign line_rd_buffer = head_wants_q ? head_line_q : next_line;
  assign line_grant = wb_rd_req && wb_rd_grant;

  // The head's want of a read is registered, computed from what moves into the head, so that the slot
  // reaches the shared port through one multiplexer from flops. It is high exactly while the head is a
  // write or merge with an idle buffer.
  always_comb begin
    if (pop && next_valid) begin
      head_wants_next = reads_slot(next.op.kind) && (line_phase_q[next_line] == LINE_IDLE) && !line_grant;
    end else if (pop || !head_valid) begin
      head_wants_next = enter_valid && reads_slot(enter.op.kind);
    end else begin
      head_wants_next = head_wants_q && !line_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_line_q  <= 1'b0;
      head_wants_q <= 1'b0;
    end else begin
      head_wants_q <= head_wants_next;
      if (pop) begin
        head_line_q <= !head_line_q;
      end
    end
  end

  for (genvar buffer = 0; buffer < LINE_BUFFERS; buffer++) begin : g_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_phase_q[buffer] <= LINE_IDLE;
      end else begin
        unique case (line_phase_q[buffer])
          LINE_IDLE: begin
            if (line_grant && (line_rd_buffer == 1'(buffer))) begin
              line_phase_q[buffer] <= LINE_WAIT;
            end
          end
          LINE_WAIT: begin
            line_phase_q[buffer] <= LINE_HELD;
          end
          LINE_HELD: begin
            if (pop && (head_line_q == 1'(buffer))) begin
              line_phase_q[buffer] <= LINE_IDLE;
            end
          end
          default: begin
            line_phase_q[buffer] <= LINE_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (line_phase_q[buffer] == LINE_WAIT) begin
        line_data_q[buffer] <= wb_rd_data;
        line_strb_q[buffer] <= wb_rd_strb;
      end
    end
  end

  // ISSUE
  // The R stage owns the array in a cycle where it writes back. An op waits while an older op of its line
  // that may still write back is in X, D or R, so a scrub or merge never lands over a younger write.
  always_comb begin
    unique case (pick_kind)
      LLC_OP_WRITE, LLC_OP_MERGE: pick_ready = (line_phase_q[head_line_q] == LINE_HELD);
      default: pick_ready = 1'b1;
    endcase
  end

  assign hazard_x = x_valid_q && may_write_back(x_op_q.op.kind) && (x_op_q.op.line == pick.op.line);
  assign hazard_d = d_valid_q && may_write_back(d_op_q.op.kind) && (d_op_q.op.line == pick.op.line);
  assign hazard_r = r_valid_q && r_ram_pending_q && (r_op_q.op.line == pick.op.line);
  assign pick_hazard = hazard_x || hazard_d || hazard_r;

  // The arrays take an access a cycle after it issues, and a read spends that cycle in X. A read goes
  // only when X holds no read and D is sure to move on, judged from flops so that the array inputs never
  // wait for a port's ready. D is then empty when the read leaves X.
  assign d_free = !d_valid_q || !r_valid_q || !r_out_pending_q;
  assign read_free = !x_valid_q && d_free;
  assign issue = pick_valid && pick_ready && !pick_hazard && !r_ram_write && !(pick_is_read && !read_free);
  assign issue_read = issue && pick_is_read;
  assign issue_write = issue && !pick_is_read;

  // ARRAYS
  assign enc_data = r_ram_write ? r_data_q
                                : ((head_kind == LLC_OP_FILL) ? fill_rd_data : line_data_q[head_line_q]);
  assign enc_poison = r_ram_write ? r_poison_q
                                  : {LLC_WORDS{(head_kind == LLC_OP_FILL) && head.fill_err}};

  rwz_llc_line_enc u_enc (
      .data  (enc_data),
      .poison(enc_poison),
      .check (enc_check)
  );

  assign ram_en = r_ram_write || issue;
  assign ram_wr = r_ram_write || issue_write;
  assign ram_addr = r_ram_write ? r_op_q.op.line : pick.op.line;
  assign ram_write = ram_en && ram_wr;
  assign inj_applied = inj_armed && ram_write;

  always_comb begin
    ram_wr_data  = enc_data;
    ram_wr_check = enc_check;
    if (r_ram_write && (r_op_q.op.kind == LLC_OP_HIT_READ)) begin
      ram_wr_check = r_check_q;
    end
    if (inj_applied) begin
      ram_wr_data  = ram_wr_data ^ inj_mask[LINE_W-1:0];
      ram_wr_check = ram_wr_check ^ inj_mask[LINE_W+:LLC_CHECK_W];
    end
  end

  rwz_ram_1p #(
      .DEPTH       (LLC_LINES_PER_SUBARRAY),
      .WIDTH       (LINE_W),
      .READ_LATENCY(RAM_READ_LATENCY)
  ) u_data_ram (
      .clk    (clk),
      .en     (ram_en),
      .wr     (ram_wr),
      .addr   (ram_addr),
      .wr_data(ram_wr_data),
      .rd_data(ram_rd_data)
  );

  rwz_ram_1p #(
      .DEPTH       (LLC_LINES_PER_SUBARRAY),
      .WIDTH       (LLC_CHECK_W),
      .READ_LATENCY(RAM_READ_LATENCY)
  ) u_check_ram (
      .clk    (clk),
      .en     (ram_en),
      .wr     (ram_wr),
      .addr   (ram_addr),
      .wr_data(ram_wr_check),
      .rd_data(ram_rd_check)
  );

  assign fill_rd_slot = head.fill_slot;
  assign fill_free_valid = issue_write && (head_kind == LLC_OP_FILL);

  // X STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= issue_read;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_read) begin
      x_op_q <= '{op: pick.op, pool: pick.pool};
      x_line_buffer_q <= head_line_q;
    end
  end

  // D STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (x_valid_q || d_advance) begin
      d_valid_q <= x_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid_q) begin
      d_op_q <= x_op_q;
      d_line_buffer_q <= x_line_buffer_q;
    end
  end

  rwz_llc_line_dec u_dec (
      .data_in      (ram_rd_data),
      .check_in     (ram_rd_check),
      .data_out     (dec_data),
      .check_out    (dec_check),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable),
      .syndrome     (dec_syndrome)
  );

  assign dec_any_uncorrectable = dec_uncorrectable != '0;

  // strobe merge
  assign merge_data = line_data_q[d_line_buffer_q];
  assign merge_strb = line_strb_q[d_line_buffer_q];

  for (genvar byte_index = 0; byte_index < LINE_STRB_W; byte_index++) begin : g_merge
    assign merged_data[byte_index/(BEAT_W/8)][(byte_index%(BEAT_W/8))*8+:8] =
        merge_strb[byte_index] ? merge_data[byte_index/(BEAT_W/8)][(byte_index%(BEAT_W/8))*8+:8]
                               : dec_data[byte_index/(BEAT_W/8)][(byte_index%(BEAT_W/8))*8+:8];
  end

  for (genvar word = 0; word < LLC_WORDS; word++) begin : g_full_word
    assign full_words[word] = &merge_strb[word*(LLC_WORD_W/8)+:(LLC_WORD_W/8)];
  end

  assign d_advance = d_valid_q && (!r_valid_q || r_complete);

  // R STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q       <= 1'b0;
      r_ram_pending_q <= 1'b0;
      r_out_pending_q <= 1'b0;
      r_first_q       <= 1'b0;
    end else begin
      r_first_q <= d_advance;
      if (d_advance) begin
        r_valid_q <= 1'b1;
        r_ram_pending_q <= (d_op_q.op.kind == LLC_OP_MERGE)
                           || ((d_op_q.op.kind == LLC_OP_HIT_READ) && (dec_corrected != '0)
                               && !dec_any_uncorrectable);
        r_out_pending_q <= (d_op_q.op.kind != LLC_OP_MERGE);
      end else begin
        if (r_complete) begin
          r_valid_q <= 1'b0;
        end
        r_ram_pending_q <= 1'b0;
        if (r_out_done) begin
          r_out_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_advance) begin
      r_op_q <= d_op_q;
      r_data_q <= (d_op_q.op.kind == LLC_OP_MERGE) ? merged_data : dec_data;
      r_check_q <= dec_check;
      r_poison_q <= (d_op_q.op.kind == LLC_OP_MERGE) ? (dec_uncorrectable & ~full_words) : '0;
      r_err_q    <= (d_op_q.op.kind == LLC_OP_MERGE) ? ((dec_uncorrectable & ~full_words) != '0)
                                                     : dec_any_uncorrectable;
      r_scrub_q  <= (d_op_q.op.kind == LLC_OP_HIT_READ) && (dec_corrected != '0) && !dec_any_uncorrectable;
      r_corrected_q <= (d_op_q.op.kind == LLC_OP_MERGE) ? (dec_corrected & ~full_words) : dec_corrected;
      r_uncorrectable_q <= (d_op_q.op.kind == LLC_OP_MERGE) ? (dec_uncorrectable & ~full_words)
                                                            : dec_uncorrectable;
      r_syndrome_q <= dec_syndrome;
    end
  end

  // ERROR SUMMARY
  // lowest uncorrectable word, else lowest corrected one
  always_comb begin
    r_error_words = '0;
    r_first_syndrome = '0;
    r_first_word = '0;
    for (int word = LLC_WORDS - 1; word >= 0; word--) begin
      r_error_words = r_error_words + LLC_WORD_CNT_W'(r_corrected_q[word] || r_uncorrectable_q[word]);
      if (r_corrected_q[word] && (r_uncorrectable_q == '0)) begin
        r_first_syndrome = r_syndrome_q[word];
        r_first_word = LLC_WAY_W'(word);
      end
      if (r_uncorrectable_q[word]) begin
        r_first_syndrome = r_syndrome_q[word];
        r_first_word = LLC_WAY_W'(word);
      end
    end
  end

  // The corrected line goes back before any younger op of its line reaches the array. It is skipped when
  // the next queued op writes that line anyway.
  assign r_skip = r_scrub_q && head_valid && !head_is_read && (head.op.line == r_op_q.op.line);
  assign r_ram_write = r_valid_q && r_ram_pending_q && !r_skip;

  assign ldb_wr_valid = r_valid_q && r_out_pending_q && (r_op_q.op.kind == LLC_OP_HIT_READ);
  assign ldb_wr = '{entry: r_op_q.op.entry, err: r_err_q, data: r_data_q};
  assign wb_wr_valid = r_valid_q && r_out_pending_q && (r_op_q.op.kind == LLC_OP_VICTIM_READ);
  assign wb_wr = '{slot: r_op_q.op.slot, err: r_err_q, data: r_data_q};
  assign r_out_done = !r_out_pending_q || (ldb_wr_valid && ldb_wr_grant) || (wb_wr_valid && wb_wr_grant);
  assign r_complete = r_valid_q && r_out_done;

  // COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_valid_q <= 1'b0;
      wr_done_valid_q <= 1'b0;
      err_valid_q     <= 1'b0;
    end else begin
      rd_done_valid_q <= r_complete;
      wr_done_valid_q <= issue_write;
      err_valid_q     <= r_first_q && ((r_corrected_q != '0) || (r_uncorrectable_q != '0));
    end
  end

  always_ff @(posedge clk) begin
    if (r_complete) begin
      rd_done_q <= '{
          kind: r_op_q.op.kind,
          pool: r_op_q.pool,
          entry: r_op_q.op.entry,
          slot: r_op_q.op.slot,
          line: r_op_q.op.line,
          err: r_err_q
      };
    end
    if (issue_write) begin
      wr_done_q <= '{
          kind: head_kind,
          pool: head.pool,
          entry: head.op.entry,
          slot: head.op.slot,
          line: head.op.line,
          err: (head_kind == LLC_OP_FILL) && head.fill_err
      };
    end
    if (r_first_q) begin
      err_q <= '{
          uncorrected: r_uncorrectable_q != '0,
          words: r_error_words,
          set: {r_op_q.op.line[LLC_LINE_IDX_W-1:LLC_WAY_W], SUBARRAY},
          way: r_op_q.op.line[LLC_WAY_W-1:0],
          tag: r_op_q.op.tag,
          word: r_first_word,
          syndrome: r_first_syndrome
      };
    end
  end

  assign rd_done_valid = rd_done_valid_q;
  assign rd_done = rd_done_q;
  assign wr_done_valid = wr_done_valid_q;
  assign wr_done = wr_done_q;
  assign err_valid = err_valid_q;
  assign err = err_q;

endmodule
