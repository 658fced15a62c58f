// Fill buffer of the LLC data unit, fed from R beats on their way to the line-data slots.
module rwz_llc_data_fill
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // R BEATS
    input  logic        r_valid,
    input  llc_r_beat_t r,
    output logic        r_ready,
    input  trk_vec_t    fill_pending, // entries whose R data fills a way

    // WHOLE LINE IN
    output logic           line_done_valid,
    output trk_idx_t       line_done_entry,
    output llc_fill_slot_t line_done_slot,
    output logic           line_done_err,

    // SUB-ARRAY READS
    input  llc_fill_slot_t [SUBARRAYS-1:0]                     rd_slot,
    output beat_t          [SUBARRAYS-1:0][BEATS_PER_LINE-1:0] rd_data,
    input  logic           [SUBARRAYS-1:0]                     free_valid,
    input  llc_fill_slot_t [SUBARRAYS-1:0]                     free_slot
);

  typedef logic [LLC_FILL_SLOTS-1:0] fill_vec_t;

  fill_vec_t busy_q;  // beat 0 in
  fill_vec_t full_q;  // both beats in
  fill_vec_t err_q;
  trk_idx_t entry_q[LLC_FILL_SLOTS];
  beat_t [BEATS_PER_LINE-1:0] data_q[LLC_FILL_SLOTS];

  logic take;
  logic free_any;
  llc_fill_slot_t alloc_slot;
  fill_vec_t open_match;
  llc_fill_slot_t open_slot;
  llc_fill_slot_t wr_slot;
  fill_vec_t freed;
  logic done_valid_q;
  trk_idx_t done_entry_q;
  llc_fill_slot_t done_slot_q;
  logic done_err_q;

  // SLOT CHOICE
  // A first beat takes the lowest free slot and a second beat finds the slot of its entry, so R is held
  // only at the first beat of a fill, and only while every slot is taken.
  always_comb begin
    free_any   = 1'b0;
    alloc_slot = '0;
    for (int slot = LLC_FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_any   = 1'b1;
        alloc_slot = LLC_FILL_SLOT_W'(slot);
      end
    end
  end

  always_comb begin
    open_slot = '0;
    for (int slot = 0; slot < LLC_FILL_SLOTS; slot++) begin
      open_match[slot] = busy_q[slot] && !full_q[slot] && (entry_q[slot] == r.entry);
      if (open_match[slot]) begin
        open_slot = LLC_FILL_SLOT_W'(slot);
      end
    end
  end

  assign r_ready = !(fill_pending[r.entry] && !r.beat && !free_any);
  assign take = r_valid && r_ready && fill_pending[r.entry];
  assign wr_slot = r.beat ? open_slot : alloc_slot;

  // SLOT STATE
  always_comb begin
    freed = '0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (free_valid[sub]) begin
        freed[free_slot[sub]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      full_q <= '0;
      err_q  <= '0;
    end else begin
      busy_q <= busy_q & ~freed;
      full_q <= full_q & ~freed;
      if (take) begin
        busy_q[wr_slot] <= 1'b1;
        full_q[wr_slot] <= r.beat;
        err_q[wr_slot]  <= r.err || (r.beat && err_q[wr_slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entry_q[wr_slot]        <= r.entry;
      data_q[wr_slot][r.beat] <= r.data;
    end
  end

  // LINE DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= take && r.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take && r.beat) begin
      done_entry_q <= r.entry;
      done_slot_q  <= open_slot;
      done_err_q   <= r.err || err_q[open_slot];
    end
  end

  assign line_done_valid = done_valid_q;
  assign line_done_entry = done_entry_q;
  assign line_done_slot  = done_slot_q;
  assign line_done_err   = done_err_q;

  // READS
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_read
    assign rd_data[sub] = data_q[rd_slot[sub]];
  end

endmodule
