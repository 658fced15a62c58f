// LLC pLRU update that makes one way the most recent.
module rwz_llc_plru_touch
  import rwz_pkg::*;
(
    input  llc_plru_t    plru,
    input  llc_way_idx_t way,
    output llc_plru_t    plru_next
);

  // Each node on the way's path marks the other child as older.
  always_comb begin
    plru_next = plru;
    for (int level = 0; level < LLC_WAY_W; level++) begin
      plru_next[(1<<level)-1+(int'(way)>>(LLC_WAY_W-level))] = !way[LLC_WAY_W-1-level];
    end
  end

endmodule
