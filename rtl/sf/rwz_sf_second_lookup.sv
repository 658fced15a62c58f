// Stage S3 decision of the second lane: a release, or a sweep pass that handles one way of its set.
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
    input sf_codeword_t [NUM_WAYS-1:0] codeword,
    output logic way_write,
    output way_idx_t way,
    output sf_codeword_t way_codeword,
    output logic [SHARER_CNT_W-1:0] way_sharers,
    output trk_update_t update,
    output logic revisit  // a selected way is left for a later pass
);

  localparam int unsigned PAGE_IN_LINE_LSB = PAGE_LSB - LINE_OFFSET_W;

  function automatic core_idx_t lowest_core(core_vec_t cores);
    core_idx_t found;
    found = '0;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      if (cores[core]) begin
        found = CORE_W'(core);
      end
    end
    return found;
  endfunction

  sf_entry_t [NUM_WAYS-1:0] entry;
  set_idx_t set;
  tag_t op_tag;
  core_vec_t releaser;

  // RELEASE HIT
  way_vec_t hit_vec;
  way_idx_t hit_way;
  logic hit;

  // SWEEP SELECTION
  way_vec_t selected;
  way_idx_t first_way;
  logic any_selected;
  logic more_selected;
  sf_entry_t chosen;
  core_vec_t removed;
  core_idx_t owner;
  logic owner_lost;
  core_vec_t bi_targets;
  logic needs_bi;
  logic sweep_write;

  sf_entry_t new_entry;
  logic [SF_ECC_W-1:0] new_check;

  assign set      = op_line[LINE_TAG_LSB-1:LINE_SET_LSB];
  assign op_tag   = op_line[LINE_ADDR_W-1:LINE_TAG_LSB];
  assign releaser = core_vec_t'(1) << op_core;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      entry[w] = sf_entry_t'(codeword[w][SF_ENTRY_W-1:0]);
    end
  end

  // TAG COMPARE AND SCOPE
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      page_t way_page;
      logic  in_scope;
      way_page = page_t'(line_addr_t'({entry[w].tag, set, BANK}) >> PAGE_IN_LINE_LSB);
      hit_vec[w] = entry[w].valid && (entry[w].tag == op_tag);
      in_scope    = scope.by_range ? ((way_page >= scope.base) && (way_page <= scope.limit)) :
                                     ((entry[w].presence & scope.cores) != '0);
      selected[w] = entry[w].valid && in_scope && (!scope.clean_only || entry[w].owned);
    end
  end

  always_comb begin
    hit_way   = '0;
    first_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        hit_way = WAY_W'(w);
      end
      if (selected[w]) begin
        first_way = WAY_W'(w);
      end
    end
  end

  assign hit           = |hit_vec;
  assign any_selected  = |selected;
  assign more_selected = (selected & (selected - 1'b1)) != '0;

  // SWEEP ACTION
  // Clean-invalidate removes the scope's bits (every bit for a range) and snoops them with
  // SnpInvalid. Clean keeps the bits, clears owned and snoops the holders with SnpShared.
  assign chosen        = entry[first_way];
  assign owner         = lowest_core(chosen.presence);
  assign removed       = scope.by_range ? chosen.presence : (chosen.presence & scope.cores);
  assign owner_lost    = chosen.owned && removed[owner];
  assign bi_targets    = scope.clean_only ? chosen.presence : removed;
  assign needs_bi      = bi_targets != '0;

  // a way that needs a BI entry and finds none is left for a revisit
  assign sweep_write   = any_selected && (!needs_bi || swp_bi_avail);
  assign revisit       = (op_kind == OP_SWP) && (more_selected || (any_selected && !sweep_write));

  // OUTCOME
  always_comb begin
    way_write       = 1'b0;
    way             = hit_way;
    new_entry       = entry[hit_way];

    update          = '0;
    update.kind     = op_kind;
    update.line     = op_line;
    update.core     = op_core;
    update.rel_core = op_core;

    if (op_kind == OP_REL) begin
      // release: drop the releaser, the entry goes when nobody is left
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
        update.bi_owner      = owner;
        update.bi_sweep      = 1'b1;
        update.bi_snp_opcode = scope.clean_only ? SNP_SHARED : SNP_INVALID;
      end
    end
  end

  // NEW ENTRY
  rwz_sf_secded_enc #(
      .DATA_W(SF_ENTRY_W)
  ) u_enc (
      .data (new_entry),
      .check(new_check)
  );

  assign way_codeword = {new_check, new_entry};

  rwz_sf_sharer_count u_count (
      .presence(new_entry.presence),
      .sharers (way_sharers)
  );

endmodule
