// LLC way choice of an allocating miss.
module rwz_llc_replace
  import rwz_pkg::*;
(
    input llc_way_vec_t way_valid,
    input llc_way_vec_t way_pinned,
    input llc_plru_t plru,
    // Allocation disabled by register, and a dirty victim with no free writeback-buffer slot, are
    // refused by the caller.
    output logic alloc_ok,  // some way is not pinned
    output llc_way_idx_t alloc_way,
    output llc_way_vec_t alloc_hot,  // the same way, one-hot, zero without alloc_ok
    output logic victim_valid  // the way holds a line that is evicted
);

  // Tree node n has children 2n+1 (lower ways) and 2n+2. A node bit of 1 marks the upper child as older.
  llc_way_vec_t candidate;
  llc_way_vec_t free_way;
  llc_way_vec_t free_hot;
  logic free_found;
  llc_plru_t node_dir;
  llc_way_vec_t victim_hot;

  // Pinned ways are left out even when invalid, because an uncorrectable tag error can drop a pinned
  // way whose entry still owns it.
  assign candidate  = ~way_pinned;
  assign free_way   = candidate & ~way_valid;
  assign free_found = |free_way;

  // FREE WAY
  // lowest invalid way that is not pinned
  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      free_hot[w] = free_way[w] && ((free_way & llc_way_vec_t'((1 << w) - 1)) == '0);
    end
  end

  // RESTRICTED TREE WALK
  // Every node picks its older child when that child holds a candidate, else the other one.
  always_comb begin
    node_dir = plru;
    for (int level = 0; level < LLC_WAY_W; level++) begin
      for (int position = 0; position < (1 << level); position++) begin
        logic lower_has;
        logic upper_has;
        lower_has = 1'b0;
        upper_has = 1'b0;
        for (int w = 0; w < LLC_WAYS; w++) begin
          if ((w >> (LLC_WAY_W - 1 - level)) == 2 * position) begin
            lower_has = lower_has || candidate[w];
          end
          if ((w >> (LLC_WAY_W - 1 - level)) == 2 * position + 1) begin
            upper_has = upper_has || candidate[w];
          end
        end
        node_dir[(1<<level)-1+position] = plru[(1<<level)-1+position] ? upper_has : !lower_has;
      end
    end
  end

  // A way is the victim when every node on its path points toward it, one AND per way.
  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      victim_hot[w] = candidate[w];
      for (int level = 0; level < LLC_WAY_W; level++) begin
        if (node_dir[(1<<level)-1+(w>>(LLC_WAY_W-level))] != w[LLC_WAY_W-1-level]) begin
          victim_hot[w] = 1'b0;
        end
      end
    end
  end

  // RESULT
  assign alloc_ok = |candidate;
  assign alloc_hot = free_found ? free_hot : victim_hot;
  assign victim_valid = alloc_ok && !free_found;

  always_comb begin
    alloc_way = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (alloc_hot[w]) begin
        alloc_way = alloc_way | LLC_WAY_W'(w);
      end
    end
  end

endmodule
