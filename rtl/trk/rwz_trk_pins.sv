// LLC way pins held by tracker entries, and the pinned ways of each lane's searched set.
module rwz_trk_pins
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PIN WRITES AT S4
    // Writer 0 is the entry of a traffic-lane lookup, 1 its victim's BI, 2 a sweep BI.
    input logic         [2:0] pin_valid,
    input trk_idx_t     [2:0] pin_entry,
    input line_addr_t   [2:0] pin_line,
    input llc_way_idx_t [2:0] pin_way,
    input trk_vec_t           freed_entries,

    // ENTRY STATE
    input  line_addr_t   entry_line[TRK_ENTRIES],
    output trk_vec_t     pinned,
    output llc_way_idx_t pinned_way[TRK_ENTRIES],

    // SEARCHES
    input  logic         [1:0] search_valid_s1,
    input  trk_search_t  [1:0] search_s1,
    output llc_way_vec_t [1:0] pinned_s3
);

  localparam int unsigned WRITERS = 3;

  trk_vec_t pin_q;
  llc_way_idx_t way_q[TRK_ENTRIES];
  trk_vec_t [WRITERS-1:0] write_onehot;

  logic [1:0] valid_s2_q;
  set_idx_t [1:0] set_s2_q;
  trk_vec_t [1:0] match_s2_q;
  llc_way_vec_t [1:0] early_s2_q;
  llc_way_vec_t [1:0] pinned_s3_q;

  function automatic llc_way_vec_t way_bit(input llc_way_idx_t way);
    return llc_way_vec_t'(1) << way;
  endfunction

  // Ways pinned by this cycle's writers in a set, before the entries hold them.
  function automatic llc_way_vec_t written_ways(input set_idx_t set);
    llc_way_vec_t ways;
    ways = '0;
    for (int w = 0; w < WRITERS; w++) begin
      if (pin_valid[w] && (pin_line[w][LINE_SET_LSB+:SET_W] == set)) begin
        ways |= way_bit(pin_way[w]);
      end
    end
    return ways;
  endfunction

  // PIN STORE
  // A pin is only written into an entry that is being activated or born, and such an entry holds
  // no pin, since every pin ends when its entry frees.
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        write_onehot[w][i] = pin_valid[w] && (pin_entry[w] == TRK_W'(i));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q <= '0;
    end else begin
      pin_q <= (pin_q & ~freed_entries) | write_onehot[0] | write_onehot[1] | write_onehot[2];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      for (int w = 0; w < WRITERS; w++) begin
        if (write_onehot[w][i]) begin
          way_q[i] <= pin_way[w];
        end
      end
    end
  end

  assign pinned = pin_q;
  assign pinned_way = way_q;

  // SET SEARCH
  // S1 compares the set of every pinned entry, as the CAM compares lines, and keeps the pins
  // written in the same cycle apart. S2 collects the ways of the matching entries, which by then
  // hold the S1 writes, adds its own cycle's writes and registers the answer for S3. A pin freed
  // meanwhile may still show, which only keeps a way from being chosen.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    trk_vec_t match_s1;
    llc_way_vec_t ways_s2;

    always_comb begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        match_s1[i] = pin_q[i] && (entry_line[i][LINE_SET_LSB+:SET_W] == search_s1[lane].line[LINE_SET_LSB+:SET_W]);
      end
    end

    always_comb begin
      ways_s2 = early_s2_q[lane] | written_ways(set_s2_q[lane]);
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (match_s2_q[lane][i] && pin_q[i]) begin
          ways_s2 |= way_bit(way_q[i]);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2_q[lane] <= 1'b0;
      end else begin
        valid_s2_q[lane] <= search_valid_s1[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (search_valid_s1[lane]) begin
        set_s2_q[lane]   <= search_s1[lane].line[LINE_SET_LSB+:SET_W];
        match_s2_q[lane] <= match_s1;
        early_s2_q[lane] <= written_ways(search_s1[lane].line[LINE_SET_LSB+:SET_W]);
      end
      if (valid_s2_q[lane]) begin
        pinned_s3_q[lane] <= ways_s2;
      end
    end
  end

  assign pinned_s3 = pinned_s3_q;

endmodule
