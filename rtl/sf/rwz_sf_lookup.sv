// S3 decision of the traffic lane.
module rwz_sf_lookup
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input op_kind_e op_kind,
    input trk_idx_t op_entry,
    input core_idx_t op_core,
    input req_opcode_e op_opcode,
    input line_addr_t op_line,
    input core_vec_t op_domain_mask,
    input logic op_strict,
    input sf_entry_t [NUM_WAYS-1:0] entry,
    input logic [NUM_WAYS-1:0][SHARER_CNT_W-1:0] sharers,
    input plru_t plru,
    input logic free_found,  // victim choice on the same ways
    input way_idx_t alloc_way,
    input way_vec_t alloc_hot,
    output logic way_write,  // the op changes one way
    output way_idx_t way,
    output way_vec_t way_hot,  // the same way, one-hot
    output sf_entry_t way_entry,
    output logic [SHARER_CNT_W-1:0] way_sharers,
    output logic plru_write,
    output plru_t plru_next,
    output logic need_victim,
    output trk_update_t update,  // park fields left clear
    output logic policy_err_valid,
    output err_class_e policy_err_cls
);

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

  // used way made most recent
  function automatic plru_t plru_touch(plru_t state, way_idx_t used);
    plru_t result;
    result = state;
    for (int level = 0; level < WAY_W; level++) begin
      result[(1<<level)-1+(int'(used)>>(WAY_W-level))] = !used[WAY_W-1-level];
    end
    return result;
  endfunction

  way_vec_t hit_vec;
  logic hit;
  way_idx_t hit_way;
  sf_entry_t hit_entry;
  tag_t op_tag;
  req_opcode_e opcode;

  core_vec_t requester;
  core_vec_t presence;
  core_vec_t others;
  core_vec_t in_domain;
  core_vec_t out_domain;
  core_vec_t targets;
  core_vec_t skipped;
  logic requester_holds;
  logic owner_targeted;

  sf_entry_t victim;

  sf_entry_t old_entry;
  sf_entry_t new_entry;
  logic domain_err;
  logic protocol_err;

  // TAG COMPARE
  assign op_tag = op_line[LINE_ADDR_W-1:LINE_TAG_LSB];

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      hit_vec[w] = entry[w].valid && (entry[w].tag == op_tag);
    end
  end

  // Valid tags in a set are distinct, so at most one way hits and its entry and index are ORed out
  // rather than muxed behind a priority encoder.
  always_comb begin
    hit_way   = '0;
    hit_entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (hit_vec[w]) begin
        hit_way   = hit_way | WAY_W'(w);
        hit_entry = hit_entry | entry[w];
      end
    end
  end

  assign hit             = |hit_vec;

  // DOMAIN MASKING
  assign opcode          = (op_opcode == REQ_RESERVED) ? REQ_READ_SHARED : op_opcode;
  assign requester       = core_vec_t'(1) << op_core;
  assign presence        = hit ? hit_entry.presence : '0;
  assign others          = presence & ~requester;
  assign in_domain       = others & op_domain_mask;
  assign out_domain      = others & ~op_domain_mask;
  assign targets         = op_strict ? others : in_domain;
  assign skipped         = op_strict ? '0 : out_domain;
  assign requester_holds = |(presence & requester);
  assign owner_targeted  = hit && hit_entry.owned && (targets != '0);

  // VICTIM
  always_comb begin
    victim = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (alloc_hot[w]) begin
        victim = victim | entry[w];
      end
    end
  end

  // OUTCOME
  always_comb begin
    old_entry            = hit ? hit_entry : victim;
    new_entry            = old_entry;
    way                  = hit ? hit_way : alloc_way;
    way_hot              = hit ? hit_vec : alloc_hot;
    way_write            = 1'b0;
    plru_write           = 1'b0;
    need_victim          = 1'b0;
    domain_err           = 1'b0;
    protocol_err         = 1'b0;

    update               = '0;
    update.kind          = op_kind;
    update.entry         = op_entry;
    update.line          = op_line;
    update.core          = op_core;
    update.rel_core      = op_core;
    update.rsp_opcode    = RSP_DATA_E;
    update.snp_opcode    = (opcode == REQ_READ_SHARED) ? SNP_SHARED : SNP_INVALID;
    update.bi_snp_opcode = SNP_INVALID;

    if (op_kind == OP_REL) begin
      // release
      if (hit && requester_holds) begin
        update.rel_hit     = 1'b1;
        way_write          = 1'b1;
        new_entry.presence = hit_entry.presence & ~requester;
        if (new_entry.presence == '0) begin
          new_entry = '0;
        end
      end
    end else begin
      way_write = 1'b1;
      plru_write = 1'b1;
      protocol_err = (op_opcode == REQ_RESERVED) ||
                     (hit && requester_holds && (opcode != REQ_CLEAN_UNIQUE));

      if (!hit) begin
        // miss
        need_victim        = !free_found;
        new_entry.valid    = 1'b1;
        new_entry.owned    = 1'b1;
        new_entry.tag      = op_tag;
        new_entry.presence = requester;
        update.mem_read_s3 = 1'b1;
        if (!free_found) begin
          update.bi_valid   = 1'b1;
          update.bi_line    = {victim.tag, op_line[LINE_TAG_LSB-1:LINE_SET_LSB], BANK};
          update.bi_targets = victim.presence;
          update.bi_owned   = victim.owned;
          update.bi_owner   = lowest_core(victim.presence);
        end
      end else if (opcode == REQ_READ_SHARED) begin
        // shared hit
        update.rsp_opcode  = RSP_DATA_S;
        new_entry.owned    = 1'b0;
        new_entry.presence = presence | requester;
        domain_err         = hit_entry.owned && (out_domain != '0);
        if (owner_targeted) begin
          update.snp_targets   = targets;
          update.owner_snooped = 1'b1;
          update.owner         = lowest_core(targets);
        end else begin
          update.mem_read_s3 = 1'b1;
        end
      end else begin
        // Unique hit. Holders skipped outside the domain keep their bit.
        new_entry.owned    = 1'b1;
        new_entry.presence = requester | skipped;
        update.snp_targets = targets;
        domain_err         = (out_domain != '0);
        if (opcode == REQ_CLEAN_UNIQUE && requester_holds) begin
          update.rsp_opcode = RSP_COMP_E;
        end else begin
          update.owner_snooped = owner_targeted;
          update.owner         = lowest_core(targets);
          update.mem_read_s3   = !owner_targeted;
        end
      end

      update.need_data = (update.rsp_opcode != RSP_COMP_E);
    end
  end

  // NEW ENTRY
  assign way_entry = new_entry;

  // SHARERS OF THE NEW ENTRY
  // The count is stepped from the hit way's own count, which always matches its presence bits,
  // rather than counted again after the outcome. The holders that a unique hit skips are counted
  // in every way beside the tag compare.
  logic [NUM_WAYS-1:0][SHARER_CNT_W-1:0] skip_count;
  logic [SHARER_CNT_W-1:0] hit_sharers;
  logic [SHARER_CNT_W-1:0] hit_skip_count;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_skip
    rwz_sf_sharer_count u_skip_count (
        .presence(entry[w].presence & ~requester & ~op_domain_mask),
        .sharers (skip_count[w])
    );
  end

  always_comb begin
    hit_sharers    = '0;
    hit_skip_count = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (hit_vec[w]) begin
        hit_sharers    = hit_sharers | sharers[w];
        hit_skip_count = hit_skip_count | skip_count[w];
      end
    end
  end

  // only read where the way is written
  always_comb begin
    if (op_kind == OP_REL) begin
      way_sharers = hit_sharers - 1'b1;
    end else if (!hit) begin
      way_sharers = SHARER_CNT_W'(1);
    end else if (opcode == REQ_READ_SHARED) begin
      way_sharers = hit_sharers + SHARER_CNT_W'(!requester_holds);
    end else begin
      way_sharers = SHARER_CNT_W'(1) + (op_strict ? '0 : hit_skip_count);
    end
  end

  assign plru_next = plru_touch(plru, way);

  // POLICY ERROR
  assign policy_err_valid = domain_err || protocol_err;
  assign policy_err_cls = domain_err ? ERR_DOMAIN : ERR_PROTOCOL;

endmodule
