// Sweep walker shared by both banks.
module rwz_sweep
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INIT WALK
    output logic     swp_pipe_init_valid,
    output row_idx_t swp_pipe_init_row,
    output logic     swp_init_done,

    // PASSES
    output logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_valid,
    output row_idx_t       [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_row,
    output logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] swp_pipe_pass_force,
    input  logic           [NUM_BANKS-1:0][SUBARRAYS-1:0] pipe_swp_pass_ready,
    output swp_scope_t                                    swp_pipe_scope,
    input  logic           [NUM_BANKS-1:0]                pipe_swp_done_valid_s4,
    input  swp_pass_done_t [NUM_BANKS-1:0]                pipe_swp_done_s4,
    input  logic           [NUM_BANKS-1:0]                trk_swp_bi_free,

    // CONTROL
    input  logic       rcfg_swp_start,
    input  swp_scope_t rcfg_swp_scope,
    output logic       swp_rcfg_done,
    output logic       swp_trk_sweep_active  // busy until last pass leaves
);

  localparam int unsigned REVISIT_DEPTH = 4;  // per cursor, above the two or three passes in flight
  localparam int unsigned LAG_LIMIT = 3;  // passes a cursor may fall behind one in four cycles

  logic                                      walk_q;
  logic                                      done_q;
  row_idx_t                                  row_q;
  logic                                      last_row;

  logic                                      sweeping_q;
  logic                                      sweep_done_q;
  swp_scope_t                                scope_q;
  logic                                      sweep_start;
  logic                                      sweep_idle;
  logic       [NUM_BANKS-1:0]                gap_q;  // pass taken last cycle
  logic       [NUM_BANKS-1:0][SUBARRAYS-1:0] offer_valid;
  row_idx_t   [NUM_BANKS-1:0][SUBARRAYS-1:0] offer_row;
  logic       [NUM_BANKS-1:0][SUBARRAYS-1:0] offer_taken;
  logic       [NUM_BANKS-1:0][SUBARRAYS-1:0] pass_done_valid;
  logic       [NUM_BANKS-1:0][SUBARRAYS-1:0] cursor_idle;
  logic       [NUM_BANKS-1:0][SUBARRAYS-1:0] cursor_done;
  logic       [NUM_BANKS-1:0][SUBARRAYS-1:0] offer_urgent;
  logic       [NUM_BANKS-1:0]                revisit_open;

  assign last_row = (row_q == row_idx_t'(ROWS_PER_SUBARRAY - 1));

  // INIT WALK
  // The walk starts on the first edge after reset, so the init valid is low while reset is held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      done_q <= 1'b0;
      row_q  <= '0;
    end else begin
      if (!walk_q && !done_q) begin
        walk_q <= 1'b1;
      end else if (walk_q && last_row) begin
        walk_q <= 1'b0;
        done_q <= 1'b1;
      end
      if (walk_q && !last_row) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  assign swp_pipe_init_valid = walk_q;
  assign swp_pipe_init_row = row_q;
  assign swp_init_done = done_q;

  // SWEEP CONTROL
  assign sweep_start = rcfg_swp_start && done_q && !sweeping_q;
  assign sweep_idle = &cursor_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q   <= 1'b0;
      sweep_done_q <= 1'b0;
    end else begin
      sweep_done_q <= sweeping_q && sweep_idle;
      if (sweep_start) begin
        sweeping_q <= 1'b1;
      end else if (sweeping_q && sweep_idle) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  // The scope stays until the next start, so passes still in flight at the end see it unchanged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_q <= '0;
    end else if (sweep_start) begin
      scope_q <= rcfg_swp_scope;
    end
  end

  assign swp_pipe_scope = scope_q;
  assign swp_rcfg_done  = sweep_done_q;
  assign swp_trk_sweep_active = sweeping_q;

  // CURSORS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    // A filter revisit waits for room for a sweep BI, since without it the pass would only come back
    // again. An LLC MAINT makes no BI and revisits for writeback slots and pins.
    assign revisit_open[bank] = scope_q.llc || trk_swp_bi_free[bank];

    for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
      assign pass_done_valid[bank][sub] = pipe_swp_done_valid_s4[bank] &&
          (pipe_swp_done_s4[bank].set[0] == sub[0]);

      rwz_sweep_cursor #(
          .QUEUE_DEPTH(REVISIT_DEPTH),
          .LAG_LIMIT  (LAG_LIMIT)
      ) u_cursor (
          .clk              (clk),
          .rst_n            (rst_n),
          .sweep_start      (sweep_start),
          .offer_valid      (offer_valid[bank][sub]),
          .offer_row        (offer_row[bank][sub]),
          .offer_taken      (offer_taken[bank][sub]),
          .pass_done_valid  (pass_done_valid[bank][sub]),
          .pass_done_revisit(pipe_swp_done_s4[bank].revisit),
          .pass_done_row    (pipe_swp_done_s4[bank].set[SET_W-1:1]),
          .revisit_open     (revisit_open[bank]),
          .partner_done     (cursor_done[bank][SUBARRAYS-1-sub]),
          .offer_urgent     (offer_urgent[bank][sub]),
          .cursor_done      (cursor_done[bank][sub]),
          .cursor_idle      (cursor_idle[bank][sub])
      );

      // Both sub-arrays are offered so that stage A can take the one its traffic lane leaves idle.
      assign swp_pipe_pass_valid[bank][sub] = sweeping_q && !gap_q[bank] && offer_valid[bank][sub];
      assign swp_pipe_pass_row[bank][sub] = offer_row[bank][sub];
      assign swp_pipe_pass_force[bank][sub] = swp_pipe_pass_valid[bank][sub] &&
          offer_urgent[bank][sub];
      assign offer_taken[bank][sub] = swp_pipe_pass_valid[bank][sub] &&
          pipe_swp_pass_ready[bank][sub];
    end

    // RATE, one set per two cycles per bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap_q[bank] <= 1'b0;
      end else begin
        gap_q[bank] <= |offer_taken[bank];
      end
    end
  end

endmodule
