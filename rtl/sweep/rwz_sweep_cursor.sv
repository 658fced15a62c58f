// Sweep cursor of one sub-array of one bank.
module rwz_sweep_cursor
  import rwz_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     sweep_start,        // walk again from row 0
    output logic     offer_valid,
    output row_idx_t offer_row,
    input  logic     offer_taken,        // offer taken by stage A
    input  logic     pass_done_valid,    // pass left S4
    input  logic     pass_done_revisit,
    input  row_idx_t pass_done_row,
    output logic     cursor_idle         // all rows done, none pending
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS_PER_SUBARRAY - 1);

  row_idx_t               row_q;
  logic                   walking_q;  // rows left for the cursor
  logic     [COUNT_W-1:0] flight_q;  // passes in flight
  logic     [COUNT_W-1:0] queued;
  logic                   retry_valid;
  row_idx_t               retry_row;
  logic                   retry_pop;
  logic                   reserve_free;
  logic                   cursor_ready;
  logic                   use_retry;

  // REVISIT QUEUE
  // Every pass in flight holds a queue slot for its possible revisit, so the push never finds the
  // queue full and the cursor stops while the slots are all held.
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_retry_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pass_done_valid && pass_done_revisit),
      .push_ready(),
      .push_data (pass_done_row),
      .pop_valid (retry_valid),
      .pop_ready (retry_pop),
      .pop_data  (retry_row),
      .count     (queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OFFER
  // New rows go first, so a row that waits for a sweep BI entry is retried only once the cursor is
  // blocked or finished, which gives the entries time to free.
  assign reserve_free = (COUNT_W'(flight_q + queued) < COUNT_W'(QUEUE_DEPTH));
  assign cursor_ready = walking_q && reserve_free;
  assign use_retry = retry_valid && !cursor_ready;
  assign offer_valid = cursor_ready || retry_valid;
  assign offer_row = use_retry ? retry_row : row_q;
  assign retry_pop = offer_taken && use_retry;
  assign cursor_idle = !walking_q && (flight_q == '0) && !retry_valid;

  // CURSOR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q     <= '0;
      walking_q <= 1'b0;
    end else if (sweep_start) begin
      row_q     <= '0;
      walking_q <= 1'b1;
    end else if (offer_taken && !use_retry) begin
      if (row_q == LAST_ROW) begin
        walking_q <= 1'b0;
      end else begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  // PASSES IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (offer_taken && !pass_done_valid) begin
      flight_q <= flight_q + 1'b1;
    end else if (!offer_taken && pass_done_valid && (flight_q != '0)) begin
      flight_q <= flight_q - 1'b1;
    end
  end

endmodule
