// Assertions on the command sequences of the reconfiguration engine.
module rwz_rcfg_chk
  import rwz_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input core_vec_t   [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input core_vec_t   [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    input logic                          reg_rcfg_cmd_valid,
    // only the op of a command and the class and count of a refusal are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rcfg_cmd_t                     reg_rcfg_cmd,
    input err_event_t                    rcfg_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          rcfg_reg_busy,
    input logic        [    EPOCH_W-1:0] rcfg_reg_epoch,
    input logic                          rcfg_reg_done,
    input logic                          rcfg_dec_swap_dmask,
    input logic                          rcfg_dec_win_copy_valid,
    input logic                          rcfg_swp_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input swp_scope_t                    rcfg_swp_scope,           // only the LLC fields are checked
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          swp_rcfg_done,
    input logic                          rcfg_mem_wb_snap,
    input logic        [  NUM_BANKS-1:0] mem_rcfg_wb_snap_busy,
    input logic                          maint_llc,
    input core_vec_t                     rcfg_ing_req_close,
    input core_vec_t                     rcfg_ing_drain_prio,
    input page_range_t [            1:0] rcfg_ing_hold,
    input page_range_t [            1:0] rcfg_trk_range,
    input page_range_t [            1:0] rcfg_byp_hold,
    input logic                          rcfg_err_valid,
    input logic                          in_swap,
    input logic        [            2:0] state_q
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_DRAIN = 3'd2;
  localparam logic [2:0] STATE_SWEEP = 3'd4;
  localparam logic [2:0] STATE_SETTLE = 3'd5;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  // MOVING CORES, found here by scanning each core's domains upward
  core_vec_t moving;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      int shadow_domain;
      int active_domain;
      shadow_domain = -1;
      active_domain = -1;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if ((shadow_domain < 0) && reg_dec_shadow_dmask[domain][core]) begin
          shadow_domain = domain;
        end
        if ((active_domain < 0) && dec_reg_active_dmask[domain][core]) begin
          active_domain = domain;
        end
      end
      moving[core] = ((shadow_domain < 0) ? 0 : shadow_domain) !=
          ((active_domain < 0) ? 0 : active_domain);
    end
  end

  // PHASE COUNTERS
  // Cycles of the last command in its drain, sweep and settle steps, for the tests that break a
  // command's duration into its steps. They start again at each command taken.
  logic [31:0] phase_drain_cycles_q;
  logic [31:0] phase_sweep_cycles_q;
  logic [31:0] phase_settle_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_drain_cycles_q  <= '0;
      phase_sweep_cycles_q  <= '0;
      phase_settle_cycles_q <= '0;
    end else if (reg_rcfg_cmd_valid && (reg_rcfg_cmd.op != CMD_NONE) && (state_q == STATE_IDLE)) begin
      phase_drain_cycles_q  <= '0;
      phase_sweep_cycles_q  <= '0;
      phase_settle_cycles_q <= '0;
    end else if (state_q != STATE_IDLE) begin
      if (state_q == STATE_DRAIN) begin
        phase_drain_cycles_q <= phase_drain_cycles_q + 1'b1;
      end
      if (state_q == STATE_SWEEP) begin
        phase_sweep_cycles_q <= phase_sweep_cycles_q + 1'b1;
      end
      if (state_q == STATE_SETTLE) begin
        phase_settle_cycles_q <= phase_settle_cycles_q + 1'b1;
      end
    end
  end

  // ONE COMMAND AT A TIME
  a_command_when_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
      reg_rcfg_cmd_valid && (reg_rcfg_cmd.op != CMD_NONE) |-> !rcfg_reg_busy);

  a_done_ends_command :
  assert property (@(posedge clk) disable iff (!checks_on) rcfg_reg_done |-> !rcfg_reg_busy && $past(
      rcfg_reg_busy
  ));

  a_done_or_refused :
  assert property (@(posedge clk) disable iff (!checks_on) !(rcfg_reg_done && rcfg_err_valid));

  a_refusal_event :
  assert property (@(posedge clk) disable iff (!checks_on)
      rcfg_err_valid |-> (rcfg_err.cls == ERR_COMMAND) && (rcfg_err.count != '0));

  // SWAP AND COPY
  a_swap_in_swap_state :
  assert property (@(posedge clk) disable iff (!checks_on) rcfg_dec_swap_dmask |-> in_swap);

  a_copy_in_swap_state :
  assert property (@(posedge clk) disable iff (!checks_on) rcfg_dec_win_copy_valid |-> in_swap);

  a_swap_or_copy :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(rcfg_dec_swap_dmask && rcfg_dec_win_copy_valid));

  a_swap_ends_command :
  assert property (@(posedge clk) disable iff (!checks_on) in_swap |=> rcfg_reg_done);

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!checks_on) in_swap |=> rcfg_reg_epoch == $past(
      rcfg_reg_epoch
  ) + 1'b1);

  a_epoch_still :
  assert property (@(posedge clk) disable iff (!checks_on) !in_swap |=> $stable(rcfg_reg_epoch));

  // CLOSE, PRIORITY AND HOLDS
  a_close_moving_only :
  assert property (@(posedge clk) disable iff (!checks_on) (rcfg_ing_req_close & ~moving) == '0);

  a_prio_closed_only :
  assert property (@(posedge clk) disable iff (!checks_on)
      (rcfg_ing_drain_prio & ~rcfg_ing_req_close) == '0);

  a_holds_agree :
  assert property (@(posedge clk) disable iff (!checks_on)
      (rcfg_ing_hold == rcfg_byp_hold) && (rcfg_ing_hold == rcfg_trk_range));

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
      !rcfg_reg_busy |-> (rcfg_ing_req_close == '0) && !rcfg_ing_hold[0].valid &&
      !rcfg_ing_hold[1].valid && !rcfg_swp_start);

  a_close_stable :
  assert property (@(posedge clk) disable iff (!checks_on) rcfg_reg_busy && $past(
      rcfg_reg_busy
  ) && ($past(
      rcfg_ing_req_close
  ) != '0) |-> rcfg_ing_req_close == $past(
      rcfg_ing_req_close
  ));

  // SWEEP HANDSHAKE
  logic sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
    end else if (rcfg_swp_start) begin
      sweep_q <= 1'b1;
    end else if (swp_rcfg_done) begin
      sweep_q <= 1'b0;
    end
  end

  a_one_sweep :
  assert property (@(posedge clk) disable iff (!checks_on) rcfg_swp_start |-> !sweep_q);

  a_no_swap_while_sweeping :
  assert property (@(posedge clk) disable iff (!checks_on) in_swap |-> !sweep_q);

  // LLC MAINT
  // The snapshot is counted from its pulse, so CMD_DONE needs it empty and at least three cycles old,
  // which leaves a registered busy in the memory masters time to show.
  localparam int unsigned SNAP_AGE_MIN = 3;

  logic       snap_seen_q;
  logic [1:0] snap_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_seen_q <= 1'b0;
      snap_age_q  <= '0;
    end else if (rcfg_mem_wb_snap) begin
      snap_seen_q <= 1'b1;
      snap_age_q  <= 2'd1;
    end else if (reg_rcfg_cmd_valid && !rcfg_reg_busy) begin
      snap_seen_q <= 1'b0;
      snap_age_q  <= '0;
    end else if (snap_seen_q && (snap_age_q != '1)) begin
      snap_age_q <= snap_age_q + 1'b1;
    end
  end

  a_llc_scope :
  assert property (@(posedge clk) disable iff (!checks_on)
      rcfg_swp_start |-> (rcfg_swp_scope.llc == maint_llc) &&
      (!maint_llc || (rcfg_swp_scope.by_range && (rcfg_swp_scope.cores == '0))));

  a_snap_for_llc_maint :
  assert property (@(posedge clk) disable iff (!checks_on)
      rcfg_mem_wb_snap |-> maint_llc && (state_q == STATE_SETTLE) && !snap_seen_q);

  a_snap_after_walk :
  assert property (@(posedge clk) disable iff (!checks_on) rcfg_mem_wb_snap |-> $past(
      swp_rcfg_done
  ));

  a_llc_done_after_snapshot :
  assert property (@(posedge clk) disable iff (!checks_on)
      rcfg_reg_done && maint_llc |-> snap_seen_q && (snap_age_q >= 2'(SNAP_AGE_MIN)) && ($past(
      mem_rcfg_wb_snap_busy
  ) == '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule
