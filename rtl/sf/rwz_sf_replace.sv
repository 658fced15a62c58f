// Victim way choice of an allocating lookup.
module rwz_sf_replace
  import rwz_pkg::*;
(
    input  way_vec_t                                  way_valid,
    input  logic     [NUM_WAYS-1:0][SHARER_CNT_W-1:0] sharers,
    input  plru_t                                     plru,
    output logic                                      free_found,
    output way_idx_t                                  way,
    output way_vec_t                                  way_hot      // the same way, one-hot
);

  // Tree node n has children 2n+1 (lower ways) and 2n+2. A node bit of 1 marks the upper child as older.
  localparam int unsigned HALF_WAYS = NUM_WAYS / 2;
  localparam int unsigned HALF_W = WAY_W - 1;

  way_vec_t free_hot;
  logic older_half;
  way_vec_t fewest_in_half;
  way_vec_t candidate;
  plru_t node_dir;
  way_vec_t victim_hot;

  // FREE WAY
  // lowest invalid way
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      free_hot[w] = !way_valid[w] && ((~way_valid & way_vec_t'((1 << w) - 1)) == '0);
    end
  end

  assign free_found = !(&way_valid);

  // FEWEST SHARERS IN THE OLDER HALF
  // Both halves are compared at once and the pLRU root then keeps one. The root comes late from a
  // merged set, so it selects the compare results rather than the compare inputs.
  assign older_half = plru[0];

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      fewest_in_half[w] = 1'b1;
      for (int k = 0; k < HALF_WAYS; k++) begin
        if (sharers[{w[WAY_W-1], HALF_W'(k)}] < sharers[w]) begin
          fewest_in_half[w] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      candidate[w] = (w[WAY_W-1] == older_half) && fewest_in_half[w];
    end
  end

  // RESTRICTED TREE WALK
  // Every node picks its older child when that child holds a candidate, else the other one.
  always_comb begin
    node_dir = plru;
    for (int level = 1; level < WAY_W; level++) begin
      for (int position = 0; position < (1 << level); position++) begin
        logic lower_has;
        logic upper_has;
        lower_has = 1'b0;
        upper_has = 1'b0;
        for (int w = 0; w < NUM_WAYS; w++) begin
          if ((w >> (WAY_W - 1 - level)) == 2 * position) begin
            lower_has = lower_has || candidate[w];
          end
          if ((w >> (WAY_W - 1 - level)) == 2 * position + 1) begin
            upper_has = upper_has || candidate[w];
          end
        end
        node_dir[(1<<level)-1+position] = plru[(1<<level)-1+position] ? upper_has : !lower_has;
      end
    end
  end

  // A way is the victim when every node on its path points toward it. All nodes are decided at
  // once, so the walk is one AND per way rather than a chain of selects.
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      victim_hot[w] = (w[WAY_W-1] == older_half);
      for (int level = 1; level < WAY_W; level++) begin
        if (node_dir[(1<<level)-1+(w>>(WAY_W-level))] != w[WAY_W-1-level]) begin
          victim_hot[w] = 1'b0;
        end
      end
    end
  end

  assign way_hot = free_found ? free_hot : victim_hot;

  always_comb begin
    way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (way_hot[w]) begin
        way = way | WAY_W'(w);
      end
    end
  end

endmodule
