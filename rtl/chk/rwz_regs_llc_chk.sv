// Assertions on the LLC registers.
module rwz_regs_llc_chk
  import rwz_pkg::*;
#(
    localparam int unsigned NUM_LLC_CLASSES = 4,
    localparam int unsigned COUNT_W         = 32,
    localparam int unsigned PERF_KINDS      = 3
) (
    input logic clk,
    input logic rst_n,

    // ERROR LOG
    input logic [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err_valid,
    input llc_err_event_t [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err,
    input logic [NUM_LLC_CLASSES-1:0] we_count,
    input logic we_err_info,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] apb_write_data,  // clear bit
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_LLC_CLASSES-1:0][COUNT_W-1:0] err_count,
    input logic info_valid,
    input logic info_overflow,
    input llc_err_event_t info,
    input logic [NUM_LLC_CLASSES-1:0] llc_irq_class_hit,

    // COUNTERS
    input llc_count_t [NUM_BANKS-1:0][1:0] pipe_reg_llc_count_s4,
    input logic [PERF_KINDS-1:0][NUM_BANKS-1:0] we_perf,
    input logic [PERF_KINDS-1:0][NUM_BANKS-1:0][COUNT_W-1:0] perf_q,

    // ECC INJECTION
    input logic [NUM_BANKS-1:0] inj_arm_q,
    input logic [NUM_BANKS-1:0] inj_done,
    input logic                 we_inj_ctrl,
    input logic [NUM_BANKS-1:0] reg_pipe_llc_inj_arm,
    input logic [NUM_BANKS-1:0] reg_llc_inj_arm
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned SUM_W = COUNT_W + 2;

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // REFERENCE ERROR COUNTS
  logic           [NUM_LLC_CLASSES-1:0][  SUM_W-1:0] event_sum;
  logic           [NUM_LLC_CLASSES-1:0]              event_hit;
  logic           [NUM_LLC_CLASSES-1:0][  SUM_W-1:0] event_sum_q;
  logic           [NUM_LLC_CLASSES-1:0]              event_hit_q;
  logic           [NUM_LLC_CLASSES-1:0][COUNT_W-1:0] count_expected_q;
  logic           [NUM_LLC_CLASSES-1:0][  SUM_W-1:0] count_total;
  llc_err_class_e                                    first_class;
  logic                                              info_clear;

  assign info_clear = we_err_info && apb_write_data[0];

  always_comb begin
    for (int c = 0; c < NUM_LLC_CLASSES; c++) begin
      event_sum[c] = '0;
      event_hit[c] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int s = 0; s < LLC_ERR_SOURCES; s++) begin
          if (bank_llc_err_valid[b][s] && (int'(bank_llc_err[b][s].cls) == c)) begin
            event_sum[c] = event_sum[c] + SUM_W'(bank_llc_err[b][s].count);
            event_hit[c] = 1'b1;
          end
        end
      end
      count_total[c] = (we_count[c] ? '0 : SUM_W'(err_count[c])) + event_sum_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_sum_q      <= '0;
      event_hit_q      <= '0;
      count_expected_q <= '0;
    end else begin
      event_sum_q <= event_sum;
      event_hit_q <= event_hit;
      for (int c = 0; c < NUM_LLC_CLASSES; c++) begin
        if (count_total[c] > SUM_W'({COUNT_W{1'b1}})) begin
          count_expected_q[c] <= '1;
        end else begin
          count_expected_q[c] <= count_total[c][COUNT_W-1:0];
        end
      end
    end
  end

  // capture order: uncorrected tag, uncorrected data, corrected tag, corrected data
  always_comb begin
    first_class = LLC_ERR_DATA_CORRECTED;
    if (event_hit_q[LLC_ERR_TAG_CORRECTED]) begin
      first_class = LLC_ERR_TAG_CORRECTED;
    end
    if (event_hit_q[LLC_ERR_DATA_UNCORRECTED]) begin
      first_class = LLC_ERR_DATA_UNCORRECTED;
    end
    if (event_hit_q[LLC_ERR_TAG_UNCORRECTED]) begin
      first_class = LLC_ERR_TAG_UNCORRECTED;
    end
  end

  for (genvar c = 0; c < NUM_LLC_CLASSES; c++) begin : g_class
    a_count_adds_and_saturates :
    assert property (@(posedge clk) disable iff (!checks_on) err_count[c] == count_expected_q[c]);

    a_class_hit_from_event :
    assert property (@(posedge clk) disable iff (!checks_on) llc_irq_class_hit[c] == event_hit_q[c]);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_source_bank
    for (genvar s = 0; s < LLC_ERR_SOURCES; s++) begin : g_source
      a_event_counts_one_or_more :
      assert property (@(posedge clk) disable iff (!checks_on)
          bank_llc_err_valid[b][s] |-> bank_llc_err[b][s].count != '0);
    end
  end

  // CAPTURE
  a_capture_holds_while_valid :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      info_valid && !info_clear
  ) |-> info_valid && $stable(
      info
  ));

  a_capture_from_event :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      (!info_valid || info_clear)
  ) |-> info_valid == $past(
      event_hit_q != '0
  ));

  a_capture_priority :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      (!info_valid || info_clear) && (event_hit_q != '0)
  ) |-> info.cls == $past(
      first_class
  ));

  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!checks_on) info_overflow |-> info_valid);

  a_later_event_overflows :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      info_valid && !info_clear && (event_hit_q != '0)
  ) |-> info_overflow);

  // HIT, MISS AND DIRTY EVICTION COUNTERS
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][1:0] lane_count;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][1:0] lane_count_q;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][COUNT_W-1:0] perf_expected_q;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][SUM_W-1:0] perf_total;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lane_count[0][b] = 2'(pipe_reg_llc_count_s4[b][0].hit) + 2'(pipe_reg_llc_count_s4[b][1].hit);
      lane_count[1][b] = 2'(pipe_reg_llc_count_s4[b][0].miss) + 2'(pipe_reg_llc_count_s4[b][1].miss);
      lane_count[2][b] = 2'(pipe_reg_llc_count_s4[b][0].dirty_evict) +
          2'(pipe_reg_llc_count_s4[b][1].dirty_evict);
    end
  end

  always_comb begin
    for (int k = 0; k < PERF_KINDS; k++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        perf_total[k][b] = (we_perf[k][b] ? '0 : SUM_W'(perf_q[k][b])) + SUM_W'(lane_count_q[k][b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_count_q    <= '0;
      perf_expected_q <= '0;
    end else begin
      lane_count_q <= lane_count;
      for (int k = 0; k < PERF_KINDS; k++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (perf_total[k][b] > SUM_W'({COUNT_W{1'b1}})) begin
            perf_expected_q[k][b] <= '1;
          end else begin
            perf_expected_q[k][b] <= perf_total[k][b][COUNT_W-1:0];
          end
        end
      end
    end
  end

  for (genvar k = 0; k < PERF_KINDS; k++) begin : g_kind
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      a_perf_adds_and_saturates :
      assert property (@(posedge clk) disable iff (!checks_on) perf_q[k][b] == perf_expected_q[k][b]);

      a_perf_saturated_holds :
      assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
          (perf_q[k][b] == '1) && !we_perf[k][b]
      ) |-> perf_q[k][b] == '1);
    end
  end

  // ECC INJECTION
  a_inj_one_bank_one_array :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(
      {reg_pipe_llc_inj_arm, reg_llc_inj_arm}
  ));

  a_inj_outputs_from_arm :
  assert property (@(posedge clk) disable iff (!checks_on)
      (reg_pipe_llc_inj_arm | reg_llc_inj_arm) == inj_arm_q);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inj
    a_inj_clears_when_used :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
        inj_arm_q[b] && inj_done[b] && !we_inj_ctrl
    ) |-> !inj_arm_q[b]);

    a_inj_arms_by_write :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $rose(
        inj_arm_q[b]
    ) |-> $past(
        we_inj_ctrl
    ));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
