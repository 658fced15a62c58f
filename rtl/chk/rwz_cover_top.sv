// Cover points of the node.
module rwz_cover_top
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB COMMAND WRITES
    input logic     cmd_write_refused,  // refused command write
    input rcfg_op_e cmd_write_op,
    input logic     init_busy,

    // RECONFIGURATION ENGINE
    input logic      cmd_take,
    input logic      cmd_refused,
    input logic      cmd_busy,
    // only op, window, scope read
    /* verilator lint_off UNUSEDSIGNAL */
    input rcfg_cmd_t cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input core_vec_t moving_cores,

    // TRACKERS, per bank
    input logic        [TRK_GENERAL-1:0] bank0_request_active,
    input logic        [TRK_GENERAL-1:0] bank0_bypass,
    input logic        [TRK_GENERAL-1:0] bank0_snoop_busy,
    input core_idx_t                     bank0_core          [TRK_GENERAL],
    input req_opcode_e                   bank0_opcode        [TRK_GENERAL],
    input logic        [TRK_GENERAL-1:0] bank1_request_active,
    input logic        [TRK_GENERAL-1:0] bank1_bypass,
    input logic        [TRK_GENERAL-1:0] bank1_snoop_busy,
    input core_idx_t                     bank1_core          [TRK_GENERAL],
    input req_opcode_e                   bank1_opcode        [TRK_GENERAL],

    // BYPASS
    input logic [NUM_WINDOWS-1:0] write_window_busy,
    input logic [AXI_BURST_W-1:0] byp_awburst,
    input logic                   byp_awvalid,
    input logic                   byp_awready,
    input logic [ AXI_RESP_W-1:0] byp_bresp,
    input logic                   byp_bvalid,
    input logic                   byp_bready,
    input logic [AXI_BURST_W-1:0] byp_arburst,
    input logic                   byp_arvalid,
    input logic                   byp_arready,
    input logic [ AXI_RESP_W-1:0] byp_rresp,
    input logic                   byp_rlast,
    input logic                   byp_rvalid,
    input logic                   byp_rready,
    input logic                   byp_wlast,
    input logic                   byp_wvalid,
    input logic                   byp_wready,

    // CORE PORTS
    input core_vec_t                 snp_both_banks,  // both banks offer snoops
    input core_vec_t                 rsp_valid,
    input core_vec_t                 rsp_ready,
    input core_rsp_t [NUM_CORES-1:0] rsp,

    // SWEEP WALKER
    input logic sweep_urgent_taken,  // a cursor at its lag limit took its pass

    // ERROR LOG
    input logic [7:0] err_class_hit
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int unsigned BURST_SLOTS = 256;  // beyond port capacity
  localparam int unsigned SLOT_W = $clog2(BURST_SLOTS);

  /* verilator lint_off SYNCASYNCNET */

  // COMMANDS
  // The engine registers a taken command, so its op is read one cycle later, in the check state.
  cover_cmd_move_accepted :
  cover property (@(posedge clk) disable iff (!checks_on) cmd_take ##1 !cmd_refused && (cmd.op == CMD_MOVE));
  cover_cmd_window_accepted :
  cover property (@(posedge clk) disable iff (!checks_on) cmd_take ##1 !cmd_refused && (cmd.op == CMD_WINDOW));
  cover_cmd_maint_accepted :
  cover property (@(posedge clk) disable iff (!checks_on) cmd_take ##1 !cmd_refused && (cmd.op == CMD_MAINT));

  // refused while busy
  cover_cmd_move_refused_busy :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_write_refused && !init_busy && (cmd_write_op == CMD_MOVE));
  cover_cmd_window_refused_busy :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_write_refused && !init_busy && (cmd_write_op == CMD_WINDOW));
  cover_cmd_maint_refused_busy :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_write_refused && !init_busy && (cmd_write_op == CMD_MAINT));
  cover_cmd_refused_init :
  cover property (@(posedge clk) disable iff (!checks_on) cmd_write_refused && init_busy);

  // refused for bad arguments
  cover_cmd_move_refused_masks :
  cover property (@(posedge clk) disable iff (!checks_on) cmd_refused && (cmd.op == CMD_MOVE));
  cover_cmd_window_refused_range :
  cover property (@(posedge clk) disable iff (!checks_on) cmd_refused && (cmd.op == CMD_WINDOW));
  cover_cmd_maint_refused_scope :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_refused && (cmd.op == CMD_MAINT) && (cmd.scope == SCOPE_RESERVED));
  cover_cmd_maint_refused_range :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_refused && (cmd.op == CMD_MAINT) && (cmd.scope == SCOPE_RANGE));
  cover_cmd_maint_refused_domain :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_refused && (cmd.op == CMD_MAINT) && (cmd.scope == SCOPE_DOMAIN));

  // a command running when reset asserts; no disable iff, the reset is the event
  cover_reset_during_move :
  cover property (@(posedge clk) cmd_busy && (cmd.op == CMD_MOVE) ##1 !rst_n);
  cover_reset_during_window :
  cover property (@(posedge clk) cmd_busy && (cmd.op == CMD_WINDOW) ##1 !rst_n);
  cover_reset_during_maint :
  cover property (@(posedge clk) cmd_busy && (cmd.op == CMD_MAINT) ##1 !rst_n);

  // SWEEP RATE
  cover_sweep_urgent_pass :
  cover property (@(posedge clk) disable iff (!checks_on) sweep_urgent_taken);

  // MOVE AND WINDOW AGAINST TRAFFIC IN FLIGHT
  core_vec_t unique_snooping;

  always_comb begin
    unique_snooping = '0;
    for (int entry = 0; entry < TRK_GENERAL; entry++) begin
      if (bank0_request_active[entry] && !bank0_bypass[entry] && bank0_snoop_busy[entry] &&
          (bank0_opcode[entry] == REQ_READ_UNIQUE)) begin
        unique_snooping[bank0_core[entry]] = 1'b1;
      end
      if (bank1_request_active[entry] && !bank1_bypass[entry] && bank1_snoop_busy[entry] &&
          (bank1_opcode[entry] == REQ_READ_UNIQUE)) begin
        unique_snooping[bank1_core[entry]] = 1'b1;
      end
    end
  end

  cover_corner_move_during_unique_snoop :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_take ##1 !cmd_refused && (cmd.op == CMD_MOVE) && ((moving_cores & unique_snooping) != '0));
  cover_corner_window_during_dma_write :
  cover property (@(posedge clk) disable iff (!checks_on)
      cmd_take ##1 !cmd_refused && (cmd.op == CMD_WINDOW) && write_window_busy[cmd.window]);

  // ERROR CLASSES
  cover_err_ecc_corrected :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_ECC_CORRECTED]);
  cover_err_ecc_uncorrected :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_ECC_UNCORRECTED]);
  cover_err_domain :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_DOMAIN]);
  cover_err_protocol :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_PROTOCOL]);
  cover_err_mem_read :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_MEM_READ]);
  cover_err_mem_write :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_MEM_WRITE]);
  cover_err_bypass_decode :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_BYPASS_DECODE]);
  cover_err_command :
  cover property (@(posedge clk) disable iff (!checks_on) err_class_hit[ERR_COMMAND]);

  // BYPASS BURST TYPES
  // B and R return in the order of AW and AR, so each burst's type is queued until its response.
  logic [       1:0] aw_type_q   [BURST_SLOTS];
  logic [SLOT_W-1:0] aw_head_q;
  logic [SLOT_W-1:0] aw_tail_q;
  logic [       1:0] ar_type_q   [BURST_SLOTS];
  logic [SLOT_W-1:0] ar_head_q;
  logic [SLOT_W-1:0] ar_tail_q;
  logic              r_slverr_q;
  logic              aw_take;
  logic              b_take;
  logic              ar_take;
  logic              r_last_take;
  logic [       1:0] b_type;
  logic [       1:0] r_type;
  logic              r_slverr;

  assign aw_take     = byp_awvalid && byp_awready;
  assign b_take      = byp_bvalid && byp_bready;
  assign ar_take     = byp_arvalid && byp_arready;
  assign r_last_take = byp_rvalid && byp_rready && byp_rlast;

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_type_q[aw_tail_q] <= byp_awburst;
    end
    if (ar_take) begin
      ar_type_q[ar_tail_q] <= byp_arburst;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q  <= '0;
      aw_tail_q  <= '0;
      ar_head_q  <= '0;
      ar_tail_q  <= '0;
      r_slverr_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (b_take) begin
        aw_head_q <= aw_head_q + 1'b1;
      end
      if (ar_take) begin
        ar_tail_q <= ar_tail_q + 1'b1;
      end
      if (byp_rvalid && byp_rready) begin
        r_slverr_q <= r_slverr && !byp_rlast;
      end
      if (r_last_take) begin
        ar_head_q <= ar_head_q + 1'b1;
      end
    end
  end

  assign b_type   = aw_type_q[aw_head_q];
  assign r_type   = ar_type_q[ar_head_q];
  assign r_slverr = r_slverr_q || (byp_rresp == RESP_SLVERR);

  cover_byp_write_incr_slverr :
  cover property (@(posedge clk) disable iff (!checks_on)
      b_take && (b_type == BURST_INCR) && (byp_bresp == RESP_SLVERR));
  cover_byp_write_wrap_slverr :
  cover property (@(posedge clk) disable iff (!checks_on)
      b_take && (b_type == BURST_WRAP) && (byp_bresp == RESP_SLVERR));
  cover_byp_write_fixed_slverr :
  cover property (@(posedge clk) disable iff (!checks_on)
      b_take && (b_type == BURST_FIXED) && (byp_bresp == RESP_SLVERR));
  cover_byp_write_incr_decerr :
  cover property (@(posedge clk) disable iff (!checks_on)
      b_take && (b_type == BURST_INCR) && (byp_bresp == RESP_DECERR));
  cover_byp_write_wrap_decerr :
  cover property (@(posedge clk) disable iff (!checks_on)
      b_take && (b_type == BURST_WRAP) && (byp_bresp == RESP_DECERR));
  cover_byp_write_fixed_decerr :
  cover property (@(posedge clk) disable iff (!checks_on)
      b_take && (b_type == BURST_FIXED) && (byp_bresp == RESP_DECERR));
  cover_byp_read_incr_slverr :
  cover property (@(posedge clk) disable iff (!checks_on)
      r_last_take && (r_type == BURST_INCR) && r_slverr);
  cover_byp_read_wrap_slverr :
  cover property (@(posedge clk) disable iff (!checks_on)
      r_last_take && (r_type == BURST_WRAP) && r_slverr);
  cover_byp_read_fixed_slverr :
  cover property (@(posedge clk) disable iff (!checks_on)
      r_last_take && (r_type == BURST_FIXED) && r_slverr);
  cover_byp_read_incr_decerr :
  cover property (@(posedge clk) disable iff (!checks_on)
      r_last_take && (r_type == BURST_INCR) && (byp_rresp == RESP_DECERR));
  cover_byp_read_wrap_decerr :
  cover property (@(posedge clk) disable iff (!checks_on)
      r_last_take && (r_type == BURST_WRAP) && (byp_rresp == RESP_DECERR));
  cover_byp_read_fixed_decerr :
  cover property (@(posedge clk) disable iff (!checks_on)
      r_last_take && (r_type == BURST_FIXED) && (byp_rresp == RESP_DECERR));

  // RESET WITH A WRITE BURST OPEN
  // AW may run ahead of W or behind it, so the count of bursts whose AW was taken and whose last W
  // beat was not is kept signed.
  localparam int unsigned OPEN_W = SLOT_W + 2;

  logic signed [OPEN_W-1:0] write_open_q;
  logic                     w_last_take;

  assign w_last_take = byp_wvalid && byp_wready && byp_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= '0;
    end else if (aw_take != w_last_take) begin
      write_open_q <= aw_take ? write_open_q + 1'b1 : write_open_q - 1'b1;
    end
  end

  // no disable iff, the reset is the event
  cover_reset_with_write_data_outstanding :
  cover property (@(posedge clk) (write_open_q > 0) ##1 !rst_n);

  // CORE PORTS
  core_vec_t data_beat_held;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      data_beat_held[core] = rsp_valid[core] && !rsp_ready[core] && rsp[core].last &&
          ((rsp[core].opcode == RSP_DATA_E) || (rsp[core].opcode == RSP_DATA_S));
    end
  end

  cover_snp_both_banks_one_core :
  cover property (@(posedge clk) disable iff (!checks_on) snp_both_banks != '0);
  cover_rsp_beat1_held :
  cover property (@(posedge clk) disable iff (!checks_on) data_beat_held != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
