// Assertions on the register block.
module rwz_regs_chk
  import rwz_pkg::*;
#(
    parameter  int unsigned NUM_ERR_SOURCES = 19,
    localparam int unsigned LOG_SOURCES     = NUM_ERR_SOURCES + 1,
    localparam int unsigned NUM_ERR_CLASSES = 8,
    localparam int unsigned COUNT_W         = 32,
    localparam int unsigned NUM_LLC_CLASSES = 4,
    localparam int unsigned IRQ_W           = NUM_ERR_CLASSES + 1 + NUM_LLC_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic                    apb_pready,
    input logic [  APB_DATA_W-1:0] apb_prdata,
    input logic                    apb_pslverr,
    input logic                    node_irq,

    // COMMAND
    input logic reg_rcfg_cmd_valid,
    input logic rcfg_reg_done,
    input logic busy,
    input logic refused_q,

    // ERROR LOG
    input logic       [NUM_ERR_SOURCES-1:0]              src_reg_err_valid,
    input err_event_t [NUM_ERR_SOURCES-1:0]              src_reg_err,
    input logic       [    LOG_SOURCES-1:0]              log_err_valid,
    input err_event_t [    LOG_SOURCES-1:0]              log_err,
    input logic       [NUM_ERR_CLASSES-1:0]              log_class_hit,
    input logic       [NUM_ERR_CLASSES-1:0]              we_count,
    input logic                                          we_err_info,
    input logic       [NUM_ERR_CLASSES-1:0][COUNT_W-1:0] err_count,
    input logic                                          info_valid,
    input logic                                          info_overflow,
    input err_event_t                                    info,
    input logic       [NUM_LLC_CLASSES-1:0]              llc_class_hit,

    // INTERRUPT
    input logic [IRQ_W-1:0] irq_status_q,
    input logic [IRQ_W-1:0] irq_enable_q,

    // ECC INJECTION
    input logic [NUM_BANKS-1:0] reg_pipe_inj_arm,
    input logic [NUM_BANKS-1:0] pipe_reg_inj_done,
    input logic                 we_inj_ctrl
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [APB_ADDR_W-1:0] ADDR_RCFG_CMD = 12'h020;
  localparam int unsigned SUM_W = COUNT_W + 2;

  logic       [NUM_ERR_CLASSES-1:0][  SUM_W-1:0] event_sum;
  logic       [NUM_ERR_CLASSES-1:0]              event_hit;
  logic       [NUM_ERR_CLASSES-1:0][  SUM_W-1:0] event_sum_q;
  logic       [NUM_ERR_CLASSES-1:0]              event_hit_q;
  logic       [NUM_ERR_CLASSES-1:0][COUNT_W-1:0] count_expected_q;
  logic       [NUM_ERR_CLASSES-1:0][  SUM_W-1:0] count_total;
  logic       [          IRQ_W-1:0]              irq_cause;
  err_class_e                                    first_class;
  logic                                          info_clear;

  assign info_clear = we_err_info && apb_pwdata[0];

  // previous cycle out of reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // REFERENCE COUNTS
  always_comb begin
    for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
      event_sum[c] = '0;
      event_hit[c] = 1'b0;
      for (int s = 0; s < LOG_SOURCES; s++) begin
        if (log_err_valid[s] && (int'(log_err[s].cls) == c)) begin
          event_sum[c] = event_sum[c] + SUM_W'(log_err[s].count);
          event_hit[c] = 1'b1;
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
      for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
        if (count_total[c] > SUM_W'({COUNT_W{1'b1}})) begin
          count_expected_q[c] <= '1;
        end else begin
          count_expected_q[c] <= count_total[c][COUNT_W-1:0];
        end
      end
    end
  end

  // capture order: uncorrected tag errors, then the lowest class
  always_comb begin
    first_class = ERR_COMMAND;
    for (int c = NUM_ERR_CLASSES - 1; c >= 0; c--) begin
      if (event_hit_q[c]) begin
        first_class = err_class_e'(c);
      end
    end
    if (event_hit_q[ERR_ECC_UNCORRECTED]) begin
      first_class = ERR_ECC_UNCORRECTED;
    end
  end

  // APB
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pready |-> apb_psel && apb_penable);

  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pslverr |-> apb_pready);

  a_first_access_cycle_completes :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && apb_psel && apb_penable && $past(
      apb_psel && !apb_penable
  ) |-> apb_pready);

  a_error_read_is_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
      apb_pslverr && !apb_pwrite |-> apb_prdata == '0);

  a_master_setup_then_access :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      apb_psel && !apb_penable
  ) |-> apb_psel && apb_penable);

  a_master_holds_transfer :
  assert property (@(posedge clk) disable iff (!checks_on)
      live_q && apb_psel && apb_penable |->
      $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || ($stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ))));

  // COMMAND
  a_command_only_when_idle :
  assert property (@(posedge clk) disable iff (!checks_on) reg_rcfg_cmd_valid |-> !$past(busy));

  a_refused_command_logged :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      apb_pslverr && apb_pwrite && (apb_paddr == ADDR_RCFG_CMD) && (apb_pstrb == '1)
  ) |-> refused_q);

  a_refusal_from_a_command_write :
  assert property (@(posedge clk) disable iff (!checks_on) refused_q |-> $past(
      apb_pslverr && apb_pwrite && (apb_paddr == ADDR_RCFG_CMD)
  ));

  // ERROR EVENTS
  for (genvar s = 0; s < NUM_ERR_SOURCES; s++) begin : g_source
    a_event_counts_one_or_more :
    assert property (@(posedge clk) disable iff (!checks_on)
        src_reg_err_valid[s] |-> src_reg_err[s].count != '0);
  end

  // COUNTERS
  for (genvar c = 0; c < NUM_ERR_CLASSES; c++) begin : g_class
    a_count_adds_and_saturates :
    assert property (@(posedge clk) disable iff (!checks_on) err_count[c] == count_expected_q[c]);

    a_saturated_count_holds :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
        (err_count[c] == '1) && !we_count[c]
    ) |-> err_count[c] == '1);

    a_class_sets_irq_status :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
        log_class_hit[c]
    ) |-> irq_status_q[c]);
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

  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      info_overflow && !info_clear
  ) |-> info_overflow);

  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!checks_on) info_overflow |-> info_valid);

  a_later_event_overflows :
  assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
      info_valid && !info_clear && (event_hit_q != '0)
  ) |-> info_overflow);

  // INTERRUPT
  assign irq_cause = {llc_class_hit, rcfg_reg_done, log_class_hit};

  for (genvar c = 0; c < NUM_LLC_CLASSES; c++) begin : g_llc_class
    a_llc_class_sets_irq_status :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
        llc_class_hit[c]
    ) |-> irq_status_q[NUM_ERR_CLASSES+1+c]);
  end

  a_irq_is_status_and_enable :
  assert property (@(posedge clk) disable iff (!checks_on) node_irq == |(irq_status_q & irq_enable_q));

  for (genvar b = 0; b < IRQ_W; b++) begin : g_irq
    a_irq_bit_has_a_cause :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $rose(
        irq_status_q[b]
    ) |-> $past(
        irq_cause[b]
    ));
  end

  // ECC INJECTION
  a_inj_one_bank :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(reg_pipe_inj_arm));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_inj_clears_when_used :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $past(
        reg_pipe_inj_arm[b] && pipe_reg_inj_done[b] && !we_inj_ctrl
    ) |-> !reg_pipe_inj_arm[b]);

    a_inj_arms_by_write :
    assert property (@(posedge clk) disable iff (!checks_on) live_q && $rose(
        reg_pipe_inj_arm[b]
    ) |-> $past(
        we_inj_ctrl
    ));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
