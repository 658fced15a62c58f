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

  fill_vec_t busy_q;  // last beat in
  fill_vec_t full_q;  // both beats in
  fill_vec_t err_q;
  trk_idx_t entry_q[LLC_FILL_SLOTS];
  beat_t [BEATS_PER_LINE-1:0] data_q[LLC_FILL_SLOTS];
  trk_vec_t first_err_q;

  logic take;
  logic take_first;
  logic take_last;
  logic free_any;
  llc_fill_slot_t alloc_slot;
  fill_vec_t freed;
  beat_t first_beat;
  logic join_valid_q;  // last beat taken last cycle, first beat on the RAM output
  llc_fill_slot_t join_slot_q;
  logic done_valid_q;
  trk_idx_t done_entry_q;
  llc_fill_slot_t done_slot_q;
  logic done_err_q;

  // FIRST BEATS
  // R may interleave the beats of many IDs, so first beats are kept per entry and never held back. Only a
  // last beat needs a line slot, and line slots drain through the queues whatever R does.
  assign r_ready = !(fill_pending[r.entry] && r.beat && !free_any);
  assign take = r_valid && r_ready && fill_pending[r.entry];
  assign take_first = take && !r.beat;
  assign take_last = take && r.beat;

  rwz_ram_1r1w #(
      .DEPTH(TRK_ENTRIES),
      .WIDTH(BEAT_W)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (take_last),
      .rd_addr(r.entry),
      .rd_data(first_beat),
      .wr_en  (take_first),
      .wr_addr(r.entry),
      .wr_data(r.data),
      .wr_mask('1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_err_q <= '0;
    end else if (take_first) begin
      first_err_q[r.entry] <= r.err;
    end
  end

  // LINE SLOTS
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
    freed = '0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (free_valid[sub]) begin
        freed[free_slot[sub]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      full_q       <= '0;
      err_q        <= '0;
      join_valid_q <= 1'b0;
    end else begin
      busy_q <= busy_q & ~freed;
      full_q <= full_q & ~freed;
      if (take_last) begin
        busy_q[alloc_slot] <= 1'b1;
        err_q[alloc_slot]  <= r.err || first_err_q[r.entry];
      end
      if (join_valid_q) begin
        full_q[join_slot_q] <= 1'b1;
      end
      join_valid_q <= take_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take_last) begin
      entry_q[alloc_slot]   <= r.entry;
      data_q[alloc_slot][1] <= r.data;
      join_slot_q           <= alloc_slot;
    end
    if (join_valid_q) begin
      data_q[join_slot_q][0] <= first_beat;
    end
  end

  // LINE DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= join_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid_q) begin
      done_entry_q <= entry_q[join_slot_q];
      done_slot_q  <= join_slot_q;
      done_err_q   <= err_q[join_slot_q];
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
