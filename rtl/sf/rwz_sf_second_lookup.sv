// S3 decision of the second lane.
module rwz_sf_second_lookup
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input op_kind_e op_kind,
    input core_idx_t op_core,
    input line_addr_t op_line,
    input swp_scope_t scope,
    input logic swp_bi_avail,
    input sf_entry_t [NUM_WAYS-1:0] entry,
    input logic [NUM_WAYS-1:0][SHARER_CNT_W-1:0] sharers,
    output logic way_write,
    output way_idx_t way,
    output way_vec_t way_hot,  // the same way, one-hot
    output sf_entry_t way_entry,
    output logic [SHARER_CNT_W-1:0] way_sharers,
    output trk_update_t update,
    output logic revisit  // way left for later pass
);

  localparam int unsigned PAGE_IN_LINE_LSB = PAGE_LSB - LINE_OFFSET_W;
  localparam int unsigned COMPARE_W = 1 << $clog2(PAGE_W);

  // Page order as a balanced tree of greater and equal pairs, so that the 16 range compares of a
  // pass take log2 of the page width in depth rather than a ripple along it.
  function automatic logic page_at_least(page_t value, page_t bound);
    logic [COMPARE_W-1:0] greater;
    logic [COMPARE_W-1:0] equal;
    greater = '0;
    equal = '1;
    greater[PAGE_W-1:0] = value & ~bound;
    equal[PAGE_W-1:0] = ~(value ^ bound);
    for (int width = COMPARE_W; width > 1; width = width / 2) begin
      for (int pair = 0; pair < width / 2; pair++) begin
        greater[pair] = greater[2*pair+1] || (equal[2*pair+1] && greater[2*pair]);
        equal[pair]   = equal[2*pair+1] && equal[2*pair];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // Lowest set bit as a one-hot vector and as an index. Each bit looks at all bits below it at once
  // rather than through a priority chain.
  function automatic way_vec_t lowest_way(way_vec_t ways);
    way_vec_t found;
    for (int w = 0; w < NUM_WAYS; w++) begin
      found[w] = ways[w] && ((ways & way_vec_t'((1 << w) - 1)) == '0);
    end
    return found;
  endfunction

  function automatic core_vec_t lowest_core(core_vec_t cores);
    core_vec_t found;
    for (int core = 0; core < NUM_CORES; core++) begin
      found[core] = cores[core] && ((cores & core_vec_t'((1 << core) - 1)) == '0);
    end
    return found;
  endfunction

  function automatic way_idx_t way_index(way_vec_t hot);
    way_idx_t index;
    index = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (hot[w]) begin
        index = index | WAY_W'(w);
      end
    end
    return index;
  endfunction

  function automatic core_idx_t core_index(core_vec_t hot);
    core_idx_t index;
    index = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (hot[core]) begin
        index = index | CORE_W'(core);
      end
    end
    return index;
  endfunction

  set_idx_t set;
  tag_t op_tag;
  core_vec_t releaser;

  // RELEASE HIT
  way_vec_t hit_vec;
  way_idx_t hit_way;
  logic hit;

  // SWEEP SELECTION
  way_vec_t selected;
  way_vec_t core_selected;
  way_vec_t first_hot;
  way_idx_t first_way;
  way_idx_t first_core_way;
  logic any_selected;
  logic more_selected;
  sf_entry_t chosen;
  core_vec_t removed;
  core_vec_t owner_hot;
  logic owner_lost;
  core_vec_t bi_targets;
  logic needs_bi;
  logic sweep_write;

  sf_entry_t new_entry;
  logic [SHARER_CNT_W-1:0] release_sharers;
  logic [SHARER_CNT_W-1:0] core_left_sharers;
  logic [SHARER_CNT_W-1:0] sweep_sharers;

  assign set      = op_line[LINE_TAG_LSB-1:LINE_SET_LSB];
  assign op_tag   = op_line[LINE_ADDR_W-1:LINE_TAG_LSB];
  assign releaser = core_vec_t'(1) << op_core;

  // TAG COMPARE AND SCOPE
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      page_t way_page;
      logic  in_scope;
      way_page = page_t'(line_addr_t'({entry[w].tag, set, BANK}) >> PAGE_IN_LINE_LSB);
      hit_vec[w] = entry[w].valid && (entry[w].tag == op_tag);
      in_scope = scope.by_range ?
          (page_at_least(way_page, scope.base) && page_at_least(scope.limit, way_page)) :
          ((entry[w].presence & scope.cores) != '0);
      // an LLC maintenance pass selects no filter way
      selected[w] = !scope.llc && entry[w].valid && in_scope &&
                    (!scope.clean_only || entry[w].owned);
      core_selected[w] = !scope.llc && entry[w].valid &&
                         ((entry[w].presence & scope.cores) != '0) && !scope.clean_only;
    end
  end

  // Valid tags are distinct, so the release hit is one-hot.
  always_comb begin
    hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end

  assign first_hot      = lowest_way(selected);
  assign first_way      = way_index(first_hot);
  assign first_core_way = way_index(lowest_way(core_selected));

  always_comb begin
    chosen = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (first_hot[w]) begin
        chosen = chosen | entry[w];
      end
    end
  end

  assign hit = |hit_vec;
  assign any_selected = |selected;
  assign more_selected = (selected & ~first_hot) != '0;

  // SWEEP ACTION
  // Clean-invalidate removes the scope's bits (every bit for a range) and snoops them with
  // SnpInvalid. Clean keeps the bits, clears owned and snoops the holders with SnpShared.
  assign owner_hot = lowest_core(chosen.presence);
  assign removed = scope.by_range ? chosen.presence : (chosen.presence & scope.cores);
  assign owner_lost = chosen.owned && ((removed & owner_hot) != '0);
  assign bi_targets = scope.clean_only ? chosen.presence : removed;
  assign needs_bi = bi_targets != '0;

  // a way that needs a BI entry and finds none is left for a revisit
  assign sweep_write   = any_selected && (!needs_bi || swp_bi_avail);
  assign revisit       = (op_kind == OP_SWP) && (more_selected || (any_selected && !sweep_write));

  // OUTCOME
  always_comb begin
    way_write       = 1'b0;
    way             = hit_way;
    way_hot         = hit_vec;
    new_entry       = entry[hit_way];

    update          = '0;
    update.kind     = op_kind;
    update.line     = op_line;
    update.core     = op_core;
    update.rel_core = op_core;

    if (op_kind == OP_REL) begin
      // release
      if (hit && ((entry[hit_way].presence & releaser) != '0)) begin
        update.rel_hit     = 1'b1;
        way_write          = 1'b1;
        new_entry.presence = entry[hit_way].presence & ~releaser;
        if (new_entry.presence == '0) begin
          new_entry = '0;
        end
      end
    end else begin
      way       = first_way;
      way_hot   = first_hot;
      new_entry = chosen;
      if (scope.clean_only) begin
        new_entry.owned = 1'b0;
      end else begin
        new_entry.presence = chosen.presence & ~removed;
        new_entry.owned    = chosen.owned && !owner_lost;
        if (new_entry.presence == '0) begin
          new_entry = '0;
        end
      end
      update.core     = '0;
      update.rel_core = '0;
      if (any_selected) begin
        update.line = {chosen.tag, set, BANK};
      end
      if (sweep_write) begin
        way_write            = 1'b1;
        update.bi_valid      = needs_bi;
        update.bi_line       = {chosen.tag, set, BANK};
        update.bi_targets    = bi_targets;
        update.bi_owned      = scope.clean_only ? chosen.owned : owner_lost;
        update.bi_owner      = core_index(owner_hot);
        update.bi_sweep      = 1'b1;
        update.bi_snp_opcode = scope.clean_only ? SNP_SHARED : SNP_INVALID;
      end
    end
  end

  // NEW ENTRY
  assign way_entry = new_entry;

  // SHARER COUNT
  // A pass keeps the chosen way's count or clears it, except a clean-invalidate by core, whose count
  // comes from a way choice of its own. The range compares thus stay off the adders.
  rwz_sf_sharer_count u_release_count (
      .presence(entry[hit_way].presence & ~releaser),
      .sharers (release_sharers)
  );

  rwz_sf_sharer_count u_core_left_count (
      .presence(entry[first_core_way].presence & ~scope.cores),
      .sharers (core_left_sharers)
  );

  always_comb begin
    if (scope.clean_only) begin
      sweep_sharers = sharers[first_way];
    end else if (scope.by_range) begin
      sweep_sharers = '0;
    end else begin
      sweep_sharers = core_left_sharers;
    end
  end

  assign way_sharers = (op_kind == OP_REL) ? release_sharers : sweep_sharers;

endmodule
