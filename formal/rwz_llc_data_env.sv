// Proof environment of the LLC data unit: the pipeline, tracker and memory around it, as assumptions.
module rwz_llc_data_env
  import rwz_pkg::*;
(
    input logic clk,

    // PIPELINE
    input llc_pool_cnt_t  [     SUBARRAYS-1:0]                      pool_take_a,
    input logic           [LLC_HOLD_PORTS-1:0]                      hold_valid_s3,
    input llc_data_hold_t [LLC_HOLD_PORTS-1:0]                      hold_s3,
    input llc_pool_cnt_t  [     SUBARRAYS-1:0]                      pool_give_s4,
    input logic           [     SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] push_valid_s4,
    input llc_data_op_t   [     SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] push_s4,

    // TRACKER AND MEMORY
    input logic                                join_valid,
    input llc_data_join_t                      join_op,
    input logic                                r_valid,
    input llc_r_beat_t                         r_beat,
    input logic                                ldb_ready,
    input logic                                wb_rd_ready,
    input beat_t          [BEATS_PER_LINE-1:0] wb_rd_data,
    input line_strb_t                          wb_rd_strb,
    input logic                                wb_wr_ready,
    input logic                                inj_arm,
    input llc_codeword_t                       inj_mask
);

  localparam tag_t MARK_A = tag_t'(1);
  localparam int unsigned OUTSTANDING_W = $clog2(LLC_POOL_PLACES + 1) + 1;

  // The proof script cuts the read data of the data and check arrays and the flags of the line decoder, so
  // any read may find corrected or uncorrectable words and a hit read may scrub. Data values are not
  // followed, only the order of the accesses.

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DATA UNIT
  logic           [SUBARRAYS-1:0] pool_ready;
  logic           [SUBARRAYS-1:0] rd_done_valid;
  llc_data_done_t [SUBARRAYS-1:0] rd_done;
  logic           [SUBARRAYS-1:0] wr_done_valid;
  llc_data_done_t [SUBARRAYS-1:0] wr_done;
  logic                           r_ready;
  logic                           ldb_valid;
  llc_ldb_wr_t                    ldb;
  logic                           wb_rd_valid;
  wb_slot_t                       wb_rd_slot;
  logic                           wb_wr_valid;
  llc_wb_wr_t                     wb_wr;
  logic                           inj_done;
  logic           [SUBARRAYS-1:0] err_valid;
  llc_data_err_t  [SUBARRAYS-1:0] err;

  rwz_llc_data #(
      .HOLD_PORTS(LLC_HOLD_PORTS)
  ) u_data (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_llc_pool_take_a  (pool_take_a),
      .llc_pipe_pool_ready   (pool_ready),
      .pipe_llc_hold_valid_s3(hold_valid_s3),
      .pipe_llc_hold_s3      (hold_s3),
      .pipe_llc_pool_give_s4 (pool_give_s4),
      .pipe_llc_push_valid_s4(push_valid_s4),
      .pipe_llc_push_s4      (push_s4),
      .trk_llc_join_valid    (join_valid),
      .trk_llc_join          (join_op),
      .llc_trk_rd_done_valid (rd_done_valid),
      .llc_trk_rd_done       (rd_done),
      .llc_trk_wr_done_valid (wr_done_valid),
      .llc_trk_wr_done       (wr_done),
      .mem_llc_r_valid       (r_valid),
      .mem_llc_r             (r_beat),
      .llc_mem_r_ready       (r_ready),
      .llc_mem_ldb_valid     (ldb_valid),
      .llc_mem_ldb           (ldb),
      .mem_llc_ldb_ready     (ldb_ready),
      .llc_mem_wb_rd_valid   (wb_rd_valid),
      .llc_mem_wb_rd_slot    (wb_rd_slot),
      .mem_llc_wb_rd_ready   (wb_rd_ready),
      .mem_llc_wb_rd_data    (wb_rd_data),
      .mem_llc_wb_rd_strb    (wb_rd_strb),
      .llc_mem_wb_wr_valid   (wb_wr_valid),
      .llc_mem_wb_wr         (wb_wr),
      .mem_llc_wb_wr_ready   (wb_wr_ready),
      .reg_llc_inj_arm       (inj_arm),
      .reg_llc_inj_mask      (inj_mask),
      .llc_reg_inj_done      (inj_done),
      .llc_err_valid         (err_valid),
      .llc_err               (err)
  );

  // POOL
  // Stage A takes places only while the pool has room, and S4 gives back no more than was taken in
  // earlier cycles and pushes no more than it gives, from port 0 up.
  logic [SUBARRAYS-1:0][OUTSTANDING_W-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        outstanding_q[sub] <= outstanding_q[sub] + OUTSTANDING_W'(pool_take_a[sub])
                              - OUTSTANDING_W'(pool_give_s4[sub]);
      end
    end
  end

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_pool
    a_take_bound :
    assume property (@(posedge clk) pool_take_a[sub] <= LLC_POOL_CNT_W'(LLC_POOL_OP_MAX));
    a_take_with_room :
    assume property (@(posedge clk) !rst_n || (pool_take_a[sub] == '0) || pool_ready[sub]);
    a_give_taken :
    assume property (@(posedge clk) OUTSTANDING_W'(pool_give_s4[sub]) <= outstanding_q[sub]);
    a_push_given :
    assume property (@(posedge clk) LLC_POOL_CNT_W'($countones(push_valid_s4[sub]))
        <= pool_give_s4[sub]);
    a_push_first_port :
    assume property (@(posedge clk) push_valid_s4[sub] != 2'b10);
  end

  // S4 pushes hit reads, victim reads and writes.
  for (genvar port = 0; port < LLC_POOL_OP_MAX; port++) begin : g_kind
    a_op_kinds :
    assume property (@(posedge clk) !push_valid_s4[0][port]
        || (push_s4[0][port].kind inside {LLC_OP_HIT_READ, LLC_OP_VICTIM_READ, LLC_OP_WRITE}));
  end

  // EVEN SUB-ARRAY
  // Every op goes to the even sub-array. The odd lane is the same module, whose parameter changes only
  // the set bit of its error reports, and the lanes share nothing that orders their ops.
  a_even_only :
  assume property (@(posedge clk) (pool_take_a[1] == '0) && (pool_give_s4[1] == '0)
      && (push_valid_s4[1] == '0));
  for (genvar port = 0; port < LLC_HOLD_PORTS; port++) begin : g_even
    a_hold_even :
    assume property (@(posedge clk) !hold_valid_s3[port] || !hold_s3[port].set[0]);
  end

  // MARKERS
  // One op or place at most carries the marker, so the properties can follow it.
  logic [SUBARRAYS*LLC_POOL_OP_MAX+LLC_HOLD_PORTS-1:0] mark_a;
  logic mark_a_used_q;

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      for (int port = 0; port < LLC_POOL_OP_MAX; port++) begin
        mark_a[sub*LLC_POOL_OP_MAX+port] = push_valid_s4[sub][port] && (push_s4[sub][port].tag == MARK_A);
      end
    end
    for (int port = 0; port < LLC_HOLD_PORTS; port++) begin
      mark_a[SUBARRAYS*LLC_POOL_OP_MAX+port] = hold_valid_s3[port] && (hold_s3[port].tag == MARK_A);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_a_used_q <= 1'b0;
    end else begin
      mark_a_used_q <= mark_a_used_q || (mark_a != '0);
    end
  end

  a_mark_a_once :
  assume property (@(posedge clk) ($countones(mark_a) <= 1) && !(mark_a_used_q && (mark_a != '0)));

  // ENTRIES
  // An entry takes a new place only once its last one has joined or its fill line is in, and it joins
  // once for a place that does not fill. The tracker keeps a stricter rule, which the bound checker asserts
  // in simulation: no new place until the op of the last one is done.
  trk_vec_t busy_q;
  trk_vec_t fill_q;
  trk_vec_t hold_now;
  trk_vec_t given_now;

  always_comb begin
    hold_now  = '0;
    given_now = '0;
    for (int port = 0; port < LLC_HOLD_PORTS; port++) begin
      if (hold_valid_s3[port]) begin
        hold_now[hold_s3[port].entry] = 1'b1;
      end
    end
    if (join_valid) begin
      given_now[join_op.entry] = 1'b1;
    end
    if (u_data.fill_done_valid) begin
      given_now[u_data.fill_done_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      fill_q <= '0;
    end else begin
      busy_q <= (busy_q & ~given_now) | hold_now;
      for (int port = 0; port < LLC_HOLD_PORTS; port++) begin
        if (hold_valid_s3[port]) begin
          fill_q[hold_s3[port].entry] <= hold_s3[port].fill;
        end
      end
    end
  end

  a_hold_free_entry :
  assume property (@(posedge clk) !rst_n || ((hold_now & busy_q) == '0));
  a_hold_distinct :
  assume property (@(posedge clk) $countones(hold_now) == $countones(hold_valid_s3));
  a_join_held :
  assume property (@(posedge clk) !rst_n || !join_valid
      || (busy_q[join_op.entry] && !fill_q[join_op.entry]));

  // FILL SLOTS
  // The proof script cuts the lanes' fill-slot frees, so that the lanes drop out. A lane frees a slot only
  // once its whole line is in, and the odd lane frees none.
  a_free_full :
  assume property (@(posedge clk) !rst_n || ((!u_data.fill_free_valid[0]
      || u_data.u_fill.full_q[u_data.fill_rd_slot[0]]) && !u_data.fill_free_valid[1]));

  // R BEATS
  // Memory returns the line of a fill once, first beat then last.
  typedef enum logic [1:0] {
    R_NONE  = 2'd0,
    R_FIRST = 2'd1,
    R_LAST  = 2'd2
  } r_expect_e;

  r_expect_e [TRK_ENTRIES-1:0] r_expect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        r_expect_q[e] <= R_NONE;
      end
    end else begin
      if (r_valid && r_ready) begin
        r_expect_q[r_beat.entry] <= r_beat.beat ? R_NONE : R_LAST;
      end
      for (int port = 0; port < LLC_HOLD_PORTS; port++) begin
        if (hold_valid_s3[port] && hold_s3[port].fill) begin
          r_expect_q[hold_s3[port].entry] <= R_FIRST;
        end
      end
    end
  end

  a_r_in_order :
  assume property (@(posedge clk) !rst_n || !r_valid || ((r_expect_q[r_beat.entry] != R_NONE)
      && (r_beat.beat == (r_expect_q[r_beat.entry] == R_LAST))));

  // unused outputs
  logic unused_outputs;

  assign unused_outputs = ^{rd_done_valid, rd_done, wr_done_valid, wr_done, ldb_valid, ldb, wb_rd_valid,
                            wb_rd_slot, wb_wr_valid, wb_wr, inj_done,
                            err_valid, err};

endmodule
