// Miter of the tracker's pin store against a copy with mutant trk-06 applied.
module rwz_trk_pins_eq_miter
  import rwz_pkg::*;
(
    input logic clk,
    input logic         [            2:0] pin_valid,
    input trk_idx_t     [            2:0] pin_entry,
    input line_addr_t   [            2:0] pin_line,
    input llc_way_idx_t [            2:0] pin_way,
    input trk_vec_t                       freed_entries,
    input line_addr_t   [TRK_ENTRIES-1:0] entry_line_in,
    input logic         [            1:0] search_valid_s1,
    input trk_search_t  [            1:0] search_s1
);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  line_addr_t entry_line[TRK_ENTRIES];

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      entry_line[i] = entry_line_in[i];
    end
  end

  // BOTH SIDES
  trk_vec_t gold_pinned;
  llc_way_idx_t gold_pinned_way[TRK_ENTRIES];
  llc_way_vec_t [1:0] gold_pinned_s3;
  trk_vec_t mutant_pinned;
  llc_way_idx_t mutant_pinned_way[TRK_ENTRIES];
  llc_way_vec_t [1:0] mutant_pinned_s3;

  rwz_trk_pins u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .pin_valid      (pin_valid),
      .pin_entry      (pin_entry),
      .pin_line       (pin_line),
      .pin_way        (pin_way),
      .freed_entries  (freed_entries),
      .entry_line     (entry_line),
      .pinned         (gold_pinned),
      .pinned_way     (gold_pinned_way),
      .search_valid_s1(search_valid_s1),
      .search_s1      (search_s1),
      .pinned_s3      (gold_pinned_s3)
  );

  rwz_trk_pins_mutant u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .pin_valid      (pin_valid),
      .pin_entry      (pin_entry),
      .pin_line       (pin_line),
      .pin_way        (pin_way),
      .freed_entries  (freed_entries),
      .entry_line     (entry_line),
      .pinned         (mutant_pinned),
      .pinned_way     (mutant_pinned_way),
      .search_valid_s1(search_valid_s1),
      .search_s1      (search_s1),
      .pinned_s3      (mutant_pinned_s3)
  );

  // S3 OF EACH SEARCH
  // The pipeline reads the pinned ways of a search only in its S3, two cycles after S1, and the
  // way of an entry only while it is pinned.
  logic [1:0] search_s2_q;
  logic [1:0] search_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_s2_q <= '0;
      search_s3_q <= '0;
    end else begin
      search_s2_q <= search_valid_s1;
      search_s3_q <= search_s2_q;
    end
  end

  trk_vec_t way_same;

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      way_same[i] = !gold_pinned[i] || (gold_pinned_way[i] == mutant_pinned_way[i]);
    end
  end

  // SAME OUTPUTS AFTER RESET
  p_same :
  assert property (@(posedge clk) !rst_n ||
      (gold_pinned == mutant_pinned) && (way_same == '1) &&
      (!search_s3_q[0] || (gold_pinned_s3[0] == mutant_pinned_s3[0])) &&
      (!search_s3_q[1] || (gold_pinned_s3[1] == mutant_pinned_s3[1])));

endmodule
