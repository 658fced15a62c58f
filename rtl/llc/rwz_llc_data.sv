// Data unit and data arrays of one bank's LLC slice.
module rwz_llc_data
  import rwz_pkg::*;
#(
    parameter int unsigned HOLD_PORTS = 3  // S3 places a cycle: request, its victim's BI, sweep BI
) (
    input logic clk,
    input logic rst_n,

    // STAGE A
    input  llc_pool_cnt_t [SUBARRAYS-1:0] pipe_llc_pool_take_a,
    output logic          [SUBARRAYS-1:0] llc_pipe_pool_ready,

    // S3 PLACES
    input logic           [HOLD_PORTS-1:0] pipe_llc_hold_valid_s3,
    input llc_data_hold_t [HOLD_PORTS-1:0] pipe_llc_hold_s3,

    // S4 PUSHES
    input llc_pool_cnt_t [SUBARRAYS-1:0]                      pipe_llc_pool_give_s4,
    input logic          [SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_valid_s4,
    input llc_data_op_t  [SUBARRAYS-1:0][LLC_POOL_OP_MAX-1:0] pipe_llc_push_s4,

    // TRACKER
    input  logic                           trk_llc_join_valid,
    input  llc_data_join_t                 trk_llc_join,
    output logic           [SUBARRAYS-1:0] llc_trk_rd_done_valid,
    output llc_data_done_t [SUBARRAYS-1:0] llc_trk_rd_done,
    output logic           [SUBARRAYS-1:0] llc_trk_wr_done_valid,
    output llc_data_done_t [SUBARRAYS-1:0] llc_trk_wr_done,

    // R BEATS
    input  logic        mem_llc_r_valid,
    input  llc_r_beat_t mem_llc_r,
    output logic        llc_mem_r_ready,

    // LINE-DATA SLOT WRITE
    output logic        llc_mem_ldb_valid,
    output llc_ldb_wr_t llc_mem_ldb,
    input  logic        mem_llc_ldb_ready,

    // WRITEBACK BUFFER
    output logic llc_mem_wb_rd_valid,
    output wb_slot_t llc_mem_wb_rd_slot,
    input logic mem_llc_wb_rd_ready,
    input beat_t [BEATS_PER_LINE-1:0] mem_llc_wb_rd_data,  // LLC_WB_RD_LATENCY after the read
    input line_strb_t mem_llc_wb_rd_strb,
    output logic llc_mem_wb_wr_valid,
    output llc_wb_wr_t llc_mem_wb_wr,
    input logic mem_llc_wb_wr_ready,

    // ECC INJECTION
    input  logic          reg_llc_inj_arm,
    input  llc_codeword_t reg_llc_inj_mask,
    output logic          llc_reg_inj_done,

    // ERRORS
    output logic          [SUBARRAYS-1:0] llc_err_valid,
    output llc_data_err_t [SUBARRAYS-1:0] llc_err
);

  localparam int unsigned PUSH_PORTS = LLC_POOL_OP_MAX + 2;
  localparam int unsigned JOIN_PORT = LLC_POOL_OP_MAX;
  localparam int unsigned FILL_PORT = LLC_POOL_OP_MAX + 1;

  typedef struct packed {
    set_idx_t     set;
    llc_way_idx_t way;
    tag_t         tag;
  } place_t;

  function automatic llc_op_e join_op_kind(input llc_join_e kind);
    case (kind)
      LLC_JOIN_WRITE: join_op_kind = LLC_OP_WRITE;
      LLC_JOIN_MERGE: join_op_kind = LLC_OP_MERGE;
      default:        join_op_kind = LLC_OP_HIT_READ;
    endcase
  endfunction

  // ENTRY PLACES
  logic join_valid_q;
  llc_data_join_t join_q;
  trk_vec_t fill_pending_q;
  place_t place_q[TRK_ENTRIES];
  place_t join_place;
  place_t fill_place;

  // FILL BUFFER
  logic fill_done_valid;
  trk_idx_t fill_done_entry;
  llc_fill_slot_t fill_done_slot;
  logic fill_done_err;
  llc_fill_slot_t [SUBARRAYS-1:0] fill_rd_slot;
  beat_t [SUBARRAYS-1:0][BEATS_PER_LINE-1:0] fill_rd_data;
  logic [SUBARRAYS-1:0] fill_free_valid;

  // LANES
  logic [SUBARRAYS-1:0][PUSH_PORTS-1:0] push_valid;
  llc_queue_op_t [SUBARRAYS-1:0][PUSH_PORTS-1:0] push;
  logic [SUBARRAYS-1:0] wb_rd_req;
  wb_slot_t [SUBARRAYS-1:0] wb_rd_slot;
  logic [SUBARRAYS-1:0] wb_rd_grant;
  logic [SUBARRAYS-1:0] wb_wr_valid;
  llc_wb_wr_t [SUBARRAYS-1:0] wb_wr;
  logic [SUBARRAYS-1:0] wb_wr_grant;
  logic [SUBARRAYS-1:0] ldb_wr_valid;
  llc_ldb_wr_t [SUBARRAYS-1:0] ldb_wr;
  logic [SUBARRAYS-1:0] ldb_wr_grant;
  logic [SUBARRAYS-1:0] inj_armed;
  logic [SUBARRAYS-1:0] ram_write;
  logic inj_applied;

  // PORT CHOICE
  logic wb_rd_sel;
  logic wb_wr_sel;
  logic ldb_sel;

  // ENTRY PLACES
  // An entry's later op is placed in S3 and joins its sub-array's queue once the tracker has its data or
  // answer, or once the fill buffer holds its whole line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending_q <= '0;
    end else begin
      if (fill_done_valid) begin
        fill_pending_q[fill_done_entry] <= 1'b0;
      end
      for (int port = 0; port < HOLD_PORTS; port++) begin
        if (pipe_llc_hold_valid_s3[port]) begin
          fill_pending_q[pipe_llc_hold_s3[port].entry] <= pipe_llc_hold_s3[port].fill;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < HOLD_PORTS; port++) begin
      if (pipe_llc_hold_valid_s3[port]) begin
        place_q[pipe_llc_hold_s3[port].entry] <= '{
            set: pipe_llc_hold_s3[port].set,
            way: pipe_llc_hold_s3[port].way,
            tag: pipe_llc_hold_s3[port].tag
        };
      end
    end
  end

  // The join is taken into a register before its place is read, to keep the tracker's timing apart from
  // the queue's. A join comes at least a cycle after the S4 pushes it must follow, so it still follows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= 1'b0;
    end else begin
      join_valid_q <= trk_llc_join_valid && (trk_llc_join.kind != LLC_JOIN_CANCEL);
    end
  end

  always_ff @(posedge clk) begin
    if (trk_llc_join_valid) begin
      join_q <= trk_llc_join;
    end
  end

  assign join_place = place_q[join_q.entry];
  assign fill_place = place_q[fill_done_entry];

  // FILL BUFFER
  rwz_llc_data_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .r_valid        (mem_llc_r_valid),
      .r              (mem_llc_r),
      .r_ready        (llc_mem_r_ready),
      .fill_pending   (fill_pending_q),
      .line_done_valid(fill_done_valid),
      .line_done_entry(fill_done_entry),
      .line_done_slot (fill_done_slot),
      .line_done_err  (fill_done_err),
      .rd_slot        (fill_rd_slot),
      .rd_data        (fill_rd_data),
      .free_valid     (fill_free_valid),
      .free_slot      (fill_rd_slot)
  );

  // QUEUE PUSHES
  // S4 ops go first, then the tracker's join, then a fill. Ops of one cycle touch different ways.
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_push
    for (genvar port = 0; port < LLC_POOL_OP_MAX; port++) begin : g_s4
      assign push_valid[sub][port] = pipe_llc_push_valid_s4[sub][port];
      assign push[sub][port] = '{
              op: pipe_llc_push_s4[sub][port],
              pool: 1'b1,
              fill_slot: '0,
              fill_err: 1'b0
          };
    end

    assign push_valid[sub][JOIN_PORT] = join_valid_q && (join_place.set[0] == 1'(sub));
    assign push[sub][JOIN_PORT] = '{
            op: '{
                kind: join_op_kind(join_q.kind),
                line: {join_place.set[SET_W-1:1], join_place.way},
                tag: join_place.tag,
                entry: join_q.entry,
                slot: join_q.slot
            },
            pool: 1'b0,
            fill_slot: '0,
            fill_err: 1'b0
        };

    assign push_valid[sub][FILL_PORT] = fill_done_valid && (fill_place.set[0] == 1'(sub));
    assign push[sub][FILL_PORT] = '{
            op: '{
                kind: LLC_OP_FILL,
                line: {fill_place.set[SET_W-1:1], fill_place.way},
                tag: fill_place.tag,
                entry: fill_done_entry,
                slot: '0
            },
            pool: 1'b0,
            fill_slot: fill_done_slot,
            fill_err: fill_done_err
        };
  end

  // SUB-ARRAYS
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_lane
    rwz_llc_data_lane #(
        .SUBARRAY  (1'(sub)),
        .PUSH_PORTS(PUSH_PORTS)
    ) u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .pipe_llc_pool_take_a (pipe_llc_pool_take_a[sub]),
        .pipe_llc_pool_give_s4(pipe_llc_pool_give_s4[sub]),
        .llc_pipe_pool_ready  (llc_pipe_pool_ready[sub]),
        .push_valid           (push_valid[sub]),
        .push                 (push[sub]),
        .fill_rd_slot         (fill_rd_slot[sub]),
        .fill_rd_data         (fill_rd_data[sub]),
        .fill_free_valid      (fill_free_valid[sub]),
        .wb_rd_req            (wb_rd_req[sub]),
        .wb_rd_slot           (wb_rd_slot[sub]),
        .wb_rd_grant          (wb_rd_grant[sub]),
        .wb_rd_data           (mem_llc_wb_rd_data),
        .wb_rd_strb           (mem_llc_wb_rd_strb),
        .wb_wr_valid          (wb_wr_valid[sub]),
        .wb_wr                (wb_wr[sub]),
        .wb_wr_grant          (wb_wr_grant[sub]),
        .ldb_wr_valid         (ldb_wr_valid[sub]),
        .ldb_wr               (ldb_wr[sub]),
        .ldb_wr_grant         (ldb_wr_grant[sub]),
        .inj_armed            (inj_armed[sub]),
        .inj_mask             (reg_llc_inj_mask),
        .ram_write            (ram_write[sub]),
        .rd_done_valid        (llc_trk_rd_done_valid[sub]),
        .rd_done              (llc_trk_rd_done[sub]),
        .wr_done_valid        (llc_trk_wr_done_valid[sub]),
        .wr_done              (llc_trk_wr_done[sub]),
        .err_valid            (llc_err_valid[sub]),
        .err                  (llc_err[sub])
    );
  end

  // SHARED PORTS
  rwz_llc_data_arb u_wb_rd_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wb_rd_req),
      .ready(mem_llc_wb_rd_ready),
      .grant(wb_rd_grant),
      .sel  (wb_rd_sel),
      .valid(llc_mem_wb_rd_valid)
  );

  assign llc_mem_wb_rd_slot = wb_rd_slot[wb_rd_sel];

  rwz_llc_data_arb u_wb_wr_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wb_wr_valid),
      .ready(mem_llc_wb_wr_ready),
      .grant(wb_wr_grant),
      .sel  (wb_wr_sel),
      .valid(llc_mem_wb_wr_valid)
  );

  assign llc_mem_wb_wr = wb_wr[wb_wr_sel];

  rwz_llc_data_arb u_ldb_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ldb_wr_valid),
      .ready(mem_llc_ldb_ready),
      .grant(ldb_wr_grant),
      .sel  (ldb_sel),
      .valid(llc_mem_ldb_valid)
  );

  assign llc_mem_ldb = ldb_wr[ldb_sel];

  // ECC INJECTION
  // The flip goes into the next array write of either sub-array, the even one first in a tie. ARM is
  // used as the register holds it, and the register clears it on the done pulse.
  assign inj_armed[0] = reg_llc_inj_arm;
  assign inj_armed[1] = reg_llc_inj_arm && !ram_write[0];
  assign inj_applied = (inj_armed & ram_write) != '0;
  assign llc_reg_inj_done = inj_applied;

endmodule
