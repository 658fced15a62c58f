// Error log and event counters of one set of error classes.
module rwz_regs_err_log
  import rwz_pkg::*;
#(
    parameter type EVENT_T = err_event_t,
    parameter type CLASS_T = err_class_e,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned EVENT_COUNT_W = ERR_COUNT_W,  // width of the count field
    parameter int unsigned NUM_SOURCES = 20,
    // capture priority, first entry highest
    parameter CLASS_T CAPTURE_ORDER[NUM_CLASSES] = '{default: CLASS_T'(0)},
    // fields kept in the captured event, per class
    parameter EVENT_T CAPTURE_KEEP[NUM_CLASSES] = '{default: EVENT_T'(0)},
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // EVENTS
    input logic   [NUM_SOURCES-1:0] src_log_err_valid,
    input EVENT_T [NUM_SOURCES-1:0] src_log_err,

    // CLEARS FROM APB WRITES
    input logic                   reg_log_info_clear,
    input logic [NUM_CLASSES-1:0] reg_log_count_clear,

    // LOG STATE
    output logic [NUM_CLASSES-1:0] log_reg_class_hit,  // classes with an event
    output logic log_reg_info_valid,
    output logic log_reg_info_overflow,
    output EVENT_T log_reg_info,
    output logic [NUM_CLASSES-1:0][COUNT_W-1:0] log_reg_count
);

  localparam int unsigned SUM_W = EVENT_COUNT_W + $clog2(NUM_SOURCES + 1);

  typedef logic [SUM_W-1:0] class_sum_t;
  typedef logic [NUM_SOURCES-1:0] source_vec_t;

  class_sum_t  [NUM_CLASSES-1:0]              class_sum;
  logic        [NUM_CLASSES-1:0]              class_hit;
  source_vec_t [NUM_CLASSES-1:0]              class_first;
  CLASS_T                                     capture_class;
  source_vec_t                                capture_pick;
  EVENT_T                                     capture_pick_event;
  EVENT_T                                     capture_event;
  logic                                       several;

  class_sum_t  [NUM_CLASSES-1:0]              sum_q;
  logic        [NUM_CLASSES-1:0]              hit_q;
  logic                                       seen_q;
  logic                                       several_q;
  /* verilator lint_off UNUSEDSIGNAL */
  EVENT_T                                     capture_q;  // its count is not kept
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                       info_valid_q;
  logic                                       info_overflow_q;
  EVENT_T                                     info_q;
  logic        [NUM_CLASSES-1:0][COUNT_W-1:0] count_q;
  logic        [NUM_CLASSES-1:0][COUNT_W-1:0] count_next;
  logic        [NUM_CLASSES-1:0][  COUNT_W:0] count_total;
  class_sum_t  [NUM_CLASSES-1:0]              count_add;

  // STAGE 1: SUMS PER CLASS
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_sum[c] = '0;
      class_hit[c] = 1'b0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (src_log_err_valid[s] && (src_log_err[s].cls == CLASS_T'(c))) begin
          class_sum[c] = class_sum[c] + SUM_W'(src_log_err[s].count);
          class_hit[c] = 1'b1;
        end
      end
    end
  end

  // STAGE 1: CAPTURE CHOICE
  // Within a class the lowest source index wins, which puts bank 0 ahead of bank 1.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_first[c] = '0;
      for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
        if (src_log_err_valid[s] && (src_log_err[s].cls == CLASS_T'(c))) begin
          class_first[c] = '0;
          class_first[c][s] = 1'b1;
        end
      end
    end

    capture_class = CAPTURE_ORDER[NUM_CLASSES-1];
    for (int r = NUM_CLASSES - 1; r >= 0; r--) begin
      if (class_hit[CAPTURE_ORDER[r]]) begin
        capture_class = CAPTURE_ORDER[r];
      end
    end
    capture_pick = class_first[capture_class];

    capture_pick_event = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (capture_pick[s]) begin
        capture_pick_event = capture_pick_event | src_log_err[s];
      end
    end
  end

  // more than one error this cycle: two reports, or one that stands for several
  always_comb begin
    several = |(src_log_err_valid & (src_log_err_valid - source_vec_t'(1)));
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (src_log_err_valid[s] && (src_log_err[s].count > EVENT_COUNT_W'(1))) begin
        several = 1'b1;
      end
    end
  end

  // STAGE 1 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q     <= '0;
      seen_q    <= 1'b0;
      several_q <= 1'b0;
    end else begin
      hit_q     <= class_hit;
      seen_q    <= |class_hit;
      several_q <= several;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_hit[c]) begin
        sum_q[c] <= class_sum[c];
      end
    end
    if (|class_hit) begin
      capture_q <= capture_pick_event;
    end
  end

  // STAGE 2: COUNTERS
  // A write clears the counter, and the events of that cycle are counted after the clear. The clear
  // only selects between two sums, so the APB write decode stays off the adder.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      count_add[c]   = hit_q[c] ? sum_q[c] : '0;
      count_total[c] = {1'b0, count_q[c]} + (COUNT_W + 1)'(count_add[c]);
      if (reg_log_count_clear[c]) begin
        count_next[c] = COUNT_W'(count_add[c]);
      end else if (count_total[c][COUNT_W]) begin
        count_next[c] = '1;
      end else begin
        count_next[c] = count_total[c][COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (reg_log_count_clear[c] || hit_q[c]) begin
          count_q[c] <= count_next[c];
        end
      end
    end
  end

  // STAGE 2: CAPTURE
  assign capture_event = capture_q & CAPTURE_KEEP[capture_q.cls];

  // A clear in the same cycle as an event clears first, so that event is captured.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_q    <= 1'b0;
      info_overflow_q <= 1'b0;
      info_q          <= '0;
    end else if (reg_log_info_clear) begin
      info_valid_q    <= seen_q;
      info_overflow_q <= seen_q && several_q;
      info_q          <= seen_q ? capture_event : '0;
    end else if (seen_q) begin
      if (!info_valid_q) begin
        info_valid_q    <= 1'b1;
        info_overflow_q <= several_q;
        info_q          <= capture_event;
      end else begin
        info_overflow_q <= 1'b1;
      end
    end
  end

  assign log_reg_class_hit     = hit_q;
  assign log_reg_info_valid    = info_valid_q;
  assign log_reg_info_overflow = info_overflow_q;
  assign log_reg_info          = info_q;
  assign log_reg_count         = count_q;

endmodule
