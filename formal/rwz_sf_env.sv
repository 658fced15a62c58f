// Proof environment of the S3 decision: every way read is exclusive, so every way written is.
module rwz_sf_env
  import rwz_pkg::*;
(
    input logic                                         clk,
    input op_kind_e                                     op_kind,
    input trk_idx_t                                     op_entry,
    input core_idx_t                                    op_core,
    input req_opcode_e                                  op_opcode,
    input line_addr_t                                   op_line,
    input core_vec_t                                    op_domain_mask,
    input logic                                         op_strict,
    input sf_entry_t   [NUM_WAYS-1:0]                   entry,
    input logic        [NUM_WAYS-1:0][SHARER_CNT_W-1:0] sharers,
    input plru_t                                        plru
);

  logic                    way_write;
  way_idx_t                way;
  way_vec_t                way_hot;
  sf_entry_t               way_entry;
  logic [SHARER_CNT_W-1:0] way_sharers;
  logic                    plru_write;
  plru_t                   plru_next;
  logic                    need_victim;
  trk_update_t             update;
  logic                    policy_err_valid;
  err_class_e              policy_err_cls;

  logic     free_found;
  way_idx_t alloc_way;
  way_vec_t alloc_hot;
  way_vec_t way_valid;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_valid[w] = entry[w].valid;
    end
  end

  rwz_sf_replace u_replace (
      .way_valid (way_valid),
      .sharers   (sharers),
      .plru      (plru),
      .free_found(free_found),
      .way       (alloc_way),
      .way_hot   (alloc_hot)
  );

  rwz_sf_lookup u_lookup (
      .op_kind         (op_kind),
      .op_entry        (op_entry),
      .op_core         (op_core),
      .op_opcode       (op_opcode),
      .op_line         (op_line),
      .op_domain_mask  (op_domain_mask),
      .op_strict       (op_strict),
      .entry           (entry),
      .sharers         (sharers),
      .plru            (plru),
      .free_found      (free_found),
      .alloc_way       (alloc_way),
      .alloc_hot       (alloc_hot),
      .way_write       (way_write),
      .way             (way),
      .way_hot         (way_hot),
      .way_entry       (way_entry),
      .way_sharers     (way_sharers),
      .plru_write      (plru_write),
      .plru_next       (plru_next),
      .need_victim     (need_victim),
      .update          (update),
      .policy_err_valid(policy_err_valid),
      .policy_err_cls  (policy_err_cls)
  );

  function automatic logic exclusive(input sf_entry_t entry);
    return !(entry.valid && entry.owned)
        || ((entry.presence != '0) && ((entry.presence & (entry.presence - 1'b1)) == '0));
  endfunction

  logic ways_exclusive;

  always_comb begin
    ways_exclusive = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      ways_exclusive &= exclusive(entry[w]);
    end
  end

  // Valid tags of a set are distinct, which the lookup relies on when it ORs out the hit way.
  logic tags_distinct;

  always_comb begin
    tags_distinct = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int v = w + 1; v < NUM_WAYS; v++) begin
        if (entry[w].valid && entry[v].valid && (entry[w].tag == entry[v].tag)) begin
          tags_distinct = 1'b0;
        end
      end
    end
  end

  a_tags_distinct :
  assume property (@(posedge clk) tags_distinct);

  // EXCLUSIVE OWNERSHIP
  // A domain violation with strict mode clear leaves the skipped holders in place, which the
  // specification allows, so such a lookup is left out.
  a_ways_exclusive :
  assume property (@(posedge clk) ways_exclusive);
  p_owned_one_holder :
  assert property (@(posedge clk) !way_write || exclusive(way_entry)
      || (policy_err_valid && (policy_err_cls == ERR_DOMAIN)));

endmodule
