// Sweep cursor of one sub-array of one bank.
module rwz_sweep_cursor
  import rwz_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned LAG_LIMIT   = 3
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
    input  logic     revisit_open,       // a queued revisit may be offered
    input  logic     partner_done,       // other cursor has no row or revisit left
    output logic     offer_urgent,       // lag at its limit
    output logic     cursor_done,        // no row or revisit left to offer
    output logic     cursor_idle         // all rows done, none pending
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS_PER_SUBARRAY - 1);
  localparam int unsigned PASS_COST = 4;  // owed cycles per pass with both cursors offering
  localparam int unsigned LAG_W = $clog2(PASS_COST * (LAG_LIMIT + 2));
  localparam logic [LAG_W-1:0] LAG_MAX = {LAG_W{1'b1}};
  localparam logic [LAG_W-1:0] URGENT_LAG = LAG_W'(PASS_COST * LAG_LIMIT);

  row_idx_t               row_q;
  logic                   walking_q;  // rows left for the cursor
  logic     [COUNT_W-1:0] flight_q;  // passes in flight
  logic     [COUNT_W-1:0] queued;
  logic                   retry_valid;
  row_idx_t               retry_row;
  logic                   retry_pop;
  logic                   retry_offer;
  logic                   reserve_free;
  logic                   cursor_ready;
  logic                   use_retry;
  logic     [  LAG_W-1:0] lag_q;  // owed cycles, four to a pass
  logic     [  LAG_W-1:0] lag_paid;
  logic     [  LAG_W-1:0] lag_step;
  logic     [    LAG_W:0] kept_sum;
  logic     [    LAG_W:0] paid_sum;
  logic     [  LAG_W-1:0] lag_kept_next;
  logic     [  LAG_W-1:0] lag_paid_next;
  logic                   urgent_q;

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
  // blocked or finished, which gives the entries time to free. A queued revisit is offered only while
  // the walker lets it, and a cursor held that way still has work left.
  assign reserve_free = (COUNT_W'(flight_q + queued) < COUNT_W'(QUEUE_DEPTH));
  assign cursor_ready = walking_q && reserve_free;
  assign retry_offer = retry_valid && revisit_open;
  assign use_retry = retry_offer && !cursor_ready;
  assign offer_valid = cursor_ready || retry_offer;
  assign offer_row = use_retry ? retry_row : row_q;
  assign retry_pop = offer_taken && use_retry;
  assign cursor_done = !walking_q && !retry_valid;
  assign cursor_idle = cursor_done && (flight_q == '0);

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

  // LAG
  // A cursor with nothing to offer drops its lag, so a cursor whose revisit slots are all held by
  // passes in flight, whose revisits are still in the pipeline, or whose revisits wait for room for a
  // sweep BI, comes back not urgent. A lag kept over that gap would make the revisit urgent, taking
  // the sub-array from traffic and the turn from the partner without being owed. A cursor ahead of
  // its share banks nothing.
  // Both outcomes are formed from the flops, and the take, which comes late through stage A, only
  // selects between them.
  assign lag_paid = (lag_q >= LAG_W'(PASS_COST)) ? lag_q - LAG_W'(PASS_COST) : '0;
  assign lag_step = partner_done ? LAG_W'(2) : LAG_W'(1);
  assign kept_sum = {1'b0, lag_q} + {1'b0, lag_step};
  assign paid_sum = {1'b0, lag_paid} + {1'b0, lag_step};
  assign lag_kept_next = kept_sum[LAG_W] ? LAG_MAX : kept_sum[LAG_W-1:0];
  assign lag_paid_next = paid_sum[LAG_W] ? LAG_MAX : paid_sum[LAG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q    <= '0;
      urgent_q <= 1'b0;
    end else if (sweep_start) begin
      lag_q    <= '0;
      urgent_q <= 1'b0;
    end else if (!offer_valid) begin
      lag_q    <= '0;
      urgent_q <= 1'b0;
    end else begin
      lag_q    <= offer_taken ? lag_paid_next : lag_kept_next;
      urgent_q <= offer_taken ? (lag_paid_next >= URGENT_LAG) : (lag_kept_next >= URGENT_LAG);
    end
  end

  assign offer_urgent = urgent_q;

endmodule
