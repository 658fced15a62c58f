// Reconfiguration engine.
module rwz_rcfg
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMANDS AND REGISTER SETS
    input  core_vec_t [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    input  win_t      [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    input  core_vec_t [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    input  win_t      [NUM_WINDOWS-1:0] dec_active_win,
    input  logic                        reg_rcfg_cmd_valid,
    input  rcfg_cmd_t                   reg_rcfg_cmd,
    input  logic                        swp_init_done,
    output logic                        rcfg_reg_busy,
    output rcfg_op_e                    rcfg_reg_op,
    output logic      [    EPOCH_W-1:0] rcfg_reg_epoch,
    output logic                        rcfg_reg_done,

    // DECODE
    output logic        rcfg_dec_swap_dmask,
    output logic        rcfg_dec_win_copy_valid,
    output window_idx_t rcfg_dec_win_copy_idx,

    // SWEEP WALKER
    output logic       rcfg_swp_start,
    output swp_scope_t rcfg_swp_scope,
    input  logic       swp_rcfg_done,

    // INGRESS
    output core_vec_t         rcfg_ing_req_close,
    output core_vec_t         rcfg_ing_drain_prio,
    output page_range_t [1:0] rcfg_ing_hold,
    input  core_vec_t         ing_rcfg_queued_cores,

    // TRACKERS
    output page_range_t [          1:0] rcfg_trk_range,
    input  logic        [NUM_BANKS-1:0] trk_rcfg_range_busy,
    input  core_vec_t   [NUM_BANKS-1:0] trk_rcfg_req_cores,
    input  core_vec_t   [NUM_BANKS-1:0] trk_rcfg_snp_cores,

    // BYPASS
    output page_range_t [            1:0] rcfg_byp_hold,
    input  logic        [NUM_WINDOWS-1:0] byp_rcfg_win_busy,

    // MEMORY MASTERS
    output logic                 rcfg_mem_wb_snap,
    input  logic [NUM_BANKS-1:0] mem_rcfg_wb_snap_busy,

    // ERRORS
    output logic       rcfg_err_valid,
    output err_event_t rcfg_err
);

  // An idle status is trusted only after this many idle cycles in a row. A request that ingress takes
  // in the cycle the close rises can be missing from both the queue and the tracker status for three
  // cycles (close registered in ingress, request granted, tracker status two registers deep), so four
  // would do. The other two allow for one more register on either path. The WINDOW holds reach their
  // statuses through the same kind of paths and use the same count.
  localparam int unsigned STATUS_SETTLE = 6;
  localparam int unsigned SETTLE_W = $clog2(STATUS_SETTLE + 1);
  localparam int unsigned ARG_W = $bits(reg_rcfg_cmd.arg);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_CHECK  = 3'd1,
    ST_DRAIN  = 3'd2,
    ST_HOLD   = 3'd3,
    ST_SWEEP  = 3'd4,
    ST_SETTLE = 3'd5,
    ST_BYPASS = 3'd6,
    ST_SWAP   = 3'd7
  } state_e;

  state_e                        state_q;
  state_e                        state_next;
  logic                          busy_q;
  rcfg_cmd_t                     cmd_q;
  logic                          early_q;  // written during init walk
  rcfg_op_e                      op_q;
  logic        [    EPOCH_W-1:0] epoch_q;
  logic                          done_q;
  logic                          err_q;
  logic        [ERR_COUNT_W-1:0] err_count_q;
  logic                          start_q;
  logic                          swap_q;
  logic                          copy_q;
  logic                          snap_q;
  core_vec_t                     moving_q;
  core_vec_t                     close_q;
  core_vec_t                     prio_q;
  page_range_t [            1:0] range_q;
  swp_scope_t                    scope_q;
  logic        [   SETTLE_W-1:0] quiet_q;

  logic                          cmd_take;
  logic                          cmd_while_busy;
  logic                          shadow_one_each;
  core_vec_t                     moving;
  win_t                          win_shadow;
  win_t                          win_active;
  logic                          window_ok;
  logic                          maint_ok;
  logic                          maint_llc;
  core_vec_t                     maint_cores;
  logic                          refuse;
  logic                          refused;
  logic                          finish;
  swp_scope_t                    scope_next;
  page_range_t [            1:0] range_next;
  core_vec_t                     req_cores;
  core_vec_t                     snp_cores;
  logic                          status_idle;
  logic                          quiet;
  logic                          in_swap;

  // COMMAND INTAKE
  // Op 0 does nothing. A command while busy cannot pass the register block, and is refused if it does.
  assign cmd_take = reg_rcfg_cmd_valid && (state_q == ST_IDLE) && (reg_rcfg_cmd.op != CMD_NONE);
  assign cmd_while_busy = reg_rcfg_cmd_valid && (state_q != ST_IDLE) &&
      (reg_rcfg_cmd.op != CMD_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q   <= '0;
      early_q <= 1'b0;
      op_q    <= CMD_NONE;
    end else if (cmd_take) begin
      cmd_q   <= reg_rcfg_cmd;
      early_q <= !swp_init_done;
      op_q    <= reg_rcfg_cmd.op;
    end
  end

  // COMMAND CHECKS
  rwz_rcfg_domains u_domains (
      .shadow_dmask   (reg_dec_shadow_dmask),
      .active_dmask   (dec_reg_active_dmask),
      .shadow_one_each(shadow_one_each),
      .moving_cores   (moving)
  );

  assign win_shadow = reg_dec_shadow_win[cmd_q.window];
  assign win_active = dec_active_win[cmd_q.window];
  assign window_ok  = !(win_shadow.nc && (win_shadow.base > win_shadow.limit));

  always_comb begin
    unique case (cmd_q.scope)
      SCOPE_RANGE: begin
        maint_ok    = (cmd_q.maint_base <= cmd_q.maint_limit);
        maint_cores = '1;
      end
      SCOPE_CORE: begin
        maint_ok    = ({1'b0, cmd_q.arg} < (ARG_W + 1)'(NUM_CORES));
        maint_cores = core_vec_t'(1) << cmd_q.arg;
      end
      SCOPE_DOMAIN: begin
        maint_ok    = ({1'b0, cmd_q.arg} < (ARG_W + 1)'(NUM_DOMAINS));
        maint_cores = dec_reg_active_dmask[cmd_q.arg[DOMAIN_W-1:0]];
      end
      default: begin
        maint_ok    = 1'b0;
        maint_cores = '0;
      end
    endcase
  end

  // An LLC MAINT walks an address range only.
  assign maint_llc = (cmd_q.op == CMD_MAINT) && cmd_q.maint_llc;

  always_comb begin
    unique case (cmd_q.op)
      CMD_MOVE:   refuse = !shadow_one_each;
      CMD_WINDOW: refuse = !window_ok;
      default:    refuse = !maint_ok || (maint_llc && (cmd_q.scope != SCOPE_RANGE));
    endcase
    if (early_q) begin
      refuse = 1'b1;
    end
  end

  // SWEEP SCOPE AND RANGES
  always_comb begin
    scope_next = '0;
    unique case (cmd_q.op)
      CMD_MOVE: begin
        scope_next.cores = moving;
      end
      CMD_WINDOW: begin
        scope_next.by_range = 1'b1;
        scope_next.base     = win_shadow.base;
        scope_next.limit    = win_shadow.limit;
        scope_next.cores    = '1;
      end
      default: begin
        scope_next.clean_only = !cmd_q.maint_clean_inv;
        scope_next.by_range   = (cmd_q.scope == SCOPE_RANGE);
        scope_next.cores      = maint_cores;
        if (cmd_q.scope == SCOPE_RANGE) begin
          scope_next.base  = cmd_q.maint_base;
          scope_next.limit = cmd_q.maint_limit;
        end
        if (maint_llc) begin
          scope_next.llc   = 1'b1;
          scope_next.cores = '0;
        end
      end
    endcase
  end

  // range 0 is the window as it is active, range 1 as it is staged
  assign range_next[0] = '{valid: win_active.nc, base: win_active.base, limit: win_active.limit};
  assign range_next[1] = '{valid: win_shadow.nc, base: win_shadow.base, limit: win_shadow.limit};

  // STATUS WAITS
  always_comb begin
    req_cores = ing_rcfg_queued_cores;
    snp_cores = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      req_cores = req_cores | trk_rcfg_req_cores[bank];
      snp_cores = snp_cores | trk_rcfg_snp_cores[bank];
    end
  end

  // The ranges drain again before the window copy, so every back-invalidation of the sweep has
  // finished when the new window goes live.
  always_comb begin
    unique case (state_q)
      ST_DRAIN:  status_idle = ((req_cores & moving_q) == '0);
      ST_SETTLE: begin
        // A MAINT waits for its sweep BIs, which the range status counts whatever the ranges. An
        // LLC MAINT also waits for the writes of the snapshot pulsed in its first SETTLE cycle. The
        // memory masters may show that busy up to five cycles late and still be seen here.
        if (cmd_q.op == CMD_MOVE) begin
          status_idle = ((snp_cores & moving_q) == '0);
        end else if (maint_llc) begin
          status_idle = (trk_rcfg_range_busy == '0) && (mem_rcfg_wb_snap_busy == '0);
        end else begin
          status_idle = (trk_rcfg_range_busy == '0);
        end
      end
      ST_HOLD:   status_idle = (trk_rcfg_range_busy == '0);
      ST_BYPASS: status_idle = !byp_rcfg_win_busy[cmd_q.window] && (trk_rcfg_range_busy == '0);
      default:   status_idle = 1'b0;
    endcase
  end

  assign quiet = status_idle && (quiet_q == SETTLE_W'(STATUS_SETTLE - 1));

  // SEQUENCE
  always_comb begin
    state_next = state_q;
    refused    = 1'b0;
    finish     = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (cmd_take) begin
          state_next = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (refuse) begin
          state_next = ST_IDLE;
          refused    = 1'b1;
        end else begin
          unique case (cmd_q.op)
            CMD_MOVE:   state_next = (moving == '0) ? ST_SWAP : ST_DRAIN;
            CMD_WINDOW: state_next = ST_HOLD;
            default: begin
              if (scope_next.by_range || (scope_next.cores != '0)) begin
                state_next = ST_SWEEP;
              end else begin
                state_next = ST_IDLE;
                finish     = 1'b1;
              end
            end
          endcase
        end
      end
      ST_DRAIN: begin
        if (quiet) begin
          state_next = ST_SWEEP;
        end
      end
      ST_HOLD: begin
        if (quiet) begin
          state_next = range_q[1].valid ? ST_SWEEP : ST_BYPASS;
        end
      end
      ST_SWEEP: begin
        if (swp_rcfg_done) begin
          unique case (cmd_q.op)
            CMD_MOVE:   state_next = ST_SETTLE;
            CMD_WINDOW: state_next = ST_BYPASS;
            default:    state_next = ST_SETTLE;
          endcase
        end
      end
      ST_SETTLE: begin
        if (quiet && (cmd_q.op != CMD_MOVE)) begin
          state_next = ST_IDLE;
          finish     = 1'b1;
        end else if (quiet) begin
          state_next = ST_SWAP;
        end
      end
      ST_BYPASS: begin
        if (quiet) begin
          state_next = ST_SWAP;
        end
      end
      default: begin
        state_next = ST_IDLE;
        finish     = 1'b1;
      end
    endcase
  end

  assign in_swap = (state_q == ST_SWAP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      busy_q  <= 1'b0;
      quiet_q <= '0;
    end else begin
      state_q <= state_next;
      busy_q  <= (state_next != ST_IDLE);
      if ((state_next != state_q) || !status_idle) begin
        quiet_q <= '0;
      end else begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q      <= 1'b0;
      err_q       <= 1'b0;
      err_count_q <= '0;
      start_q     <= 1'b0;
      swap_q      <= 1'b0;
      copy_q      <= 1'b0;
      snap_q      <= 1'b0;
    end else begin
      done_q      <= finish;
      err_q       <= refused || cmd_while_busy;
      err_count_q <= ERR_COUNT_W'(refused) + ERR_COUNT_W'(cmd_while_busy);
      start_q     <= (state_next == ST_SWEEP) && (state_q != ST_SWEEP);
      swap_q      <= (state_next == ST_SWAP) && (cmd_q.op == CMD_MOVE);
      copy_q      <= (state_next == ST_SWAP) && (cmd_q.op == CMD_WINDOW);
      snap_q      <= (state_q == ST_SWEEP) && swp_rcfg_done && maint_llc;
    end
  end

  // EPOCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (in_swap) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // CLOSE AND DRAIN PRIORITY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving_q <= '0;
      close_q  <= '0;
      prio_q   <= '0;
    end else begin
      if (state_q == ST_CHECK) begin
        moving_q <= moving;
      end
      if ((state_q == ST_CHECK) && (state_next == ST_DRAIN)) begin
        close_q <= moving;
        prio_q  <= moving;
      end else begin
        if (state_next == ST_IDLE) begin
          close_q <= '0;
        end
        if (state_next != ST_DRAIN) begin
          prio_q <= '0;
        end
      end
    end
  end

  // HOLDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_q <= '0;
    end else if ((state_q == ST_CHECK) && (state_next == ST_HOLD)) begin
      range_q <= range_next;
    end else if (state_next == ST_IDLE) begin
      range_q <= '0;
    end
  end

  // The scope stays after the sweep so that the walker and the pipelines never see it change early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_q <= '0;
    end else if ((state_q == ST_CHECK) && !refuse) begin
      scope_q <= scope_next;
    end
  end

  // OUTPUTS
  assign rcfg_reg_busy = busy_q;
  assign rcfg_reg_op = op_q;
  assign rcfg_reg_epoch = epoch_q;
  assign rcfg_reg_done = done_q;
  assign rcfg_dec_swap_dmask = swap_q;
  assign rcfg_dec_win_copy_valid = copy_q;
  assign rcfg_dec_win_copy_idx = cmd_q.window;
  assign rcfg_swp_start = start_q;
  assign rcfg_swp_scope = scope_q;
  assign rcfg_ing_req_close = close_q;
  assign rcfg_ing_drain_prio = prio_q;
  assign rcfg_ing_hold = range_q;
  assign rcfg_trk_range = range_q;
  assign rcfg_byp_hold = range_q;
  assign rcfg_mem_wb_snap = snap_q;
  assign rcfg_err_valid = err_q;

  always_comb begin
    rcfg_err       = '0;
    rcfg_err.cls   = ERR_COMMAND;
    rcfg_err.count = err_count_q;
  end

endmodule
