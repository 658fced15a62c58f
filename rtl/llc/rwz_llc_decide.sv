// S3 decision of the LLC slice for one lane.
module rwz_llc_decide
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0,
    parameter bit BI_WITH_ALLOC = 1'b1  // a BI can share its S3 with an allocating miss
) (
    // OP
    input logic       valid,      // the lookup stands
    input llc_cls_e   cls,
    input trk_idx_t   op_entry,
    input line_addr_t op_line,
    input wb_slot_t   op_slot,    // WriteBack data
    input logic       clean_only, // maintenance clean, else clean-invalidate

    // BI MADE IN THIS S3
    input logic         bi_valid,
    input tag_t         bi_tag,    // same set as the op
    input llc_way_vec_t bi_ways,   // ways that hold the BI's line
    input trk_idx_t     bi_entry,

    // SET STATE
    input llc_way_vec_t                hit_vec,     // ways that hold the op's line
    input llc_way_vec_t                in_range,    // valid ways in the maintenance range
    input llc_entry_t   [LLC_WAYS-1:0] entry,
    input llc_plru_t                   plru,
    input llc_way_vec_t                pinned,      // tracker pins and those of the op ahead
    input logic                        line_active, // an ACTIVE entry holds the line

    // ALLOCATION LIMITS
    input logic     alloc_dis,
    input logic     wb_free,
    input wb_slot_t wb_slot,

    // NEW SET STATE
    output llc_entry_t [LLC_WAYS-1:0] way_entry,  // every way, changed or not
    output llc_plru_t                 plru_next,

    // OUTCOME
    output logic        read_hit,  // request or bypass read served by a hit read
    output llc_update_t update,
    output llc_way_vec_t pin_ways,  // ways that the op and its BI pin, as update gives them
    output llc_count_t  count,
    output logic        revisit,   // maintenance pass left work in the set

    // WRITEBACK BUFFER
    output logic     wb_take_valid,
    output wb_take_t wb_take,
    output logic     wb_join_valid,
    output wb_join_t wb_join,

    // DATA UNIT
    output logic                                 hold_valid,
    output llc_data_hold_t                       hold,
    output logic                                 bi_hold_valid,
    output llc_data_hold_t                       bi_hold,
    output logic           [LLC_POOL_OP_MAX-1:0] push_valid,
    output llc_data_op_t   [LLC_POOL_OP_MAX-1:0] push
);

  function automatic llc_way_vec_t lowest_way(llc_way_vec_t ways);
    llc_way_vec_t found;
    for (int w = 0; w < LLC_WAYS; w++) begin
      found[w] = ways[w] && ((ways & llc_way_vec_t'((1 << w) - 1)) == '0);
    end
    return found;
  endfunction

  function automatic llc_way_idx_t way_index(llc_way_vec_t hot);
    llc_way_idx_t index;
    index = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (hot[w]) begin
        index = index | LLC_WAY_W'(w);
      end
    end
    return index;
  endfunction

  set_idx_t set;
  row_idx_t row;
  tag_t op_tag;

  assign set    = op_line[LINE_TAG_LSB-1:LINE_SET_LSB];
  assign row    = set[SET_W-1:1];
  assign op_tag = op_line[LINE_ADDR_W-1:LINE_TAG_LSB];

  // WAYS
  llc_way_vec_t way_valid;
  llc_way_vec_t way_dirty;
  llc_way_idx_t hit_way;
  llc_way_idx_t bi_way;
  logic hit;
  logic bi_hit;

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      way_valid[w] = entry[w].valid;
      way_dirty[w] = entry[w].valid && entry[w].dirty;
    end
  end

  assign hit     = |hit_vec;
  assign hit_way = way_index(hit_vec);
  assign bi_way  = way_index(bi_ways);
  assign bi_hit  = valid && bi_valid && (|bi_ways);

  // VICTIM CHOICE
  // The BI's way is pinned first, so the own line never takes it. The BI's ways come late from the
  // filter's victim choice, so a way is chosen ahead for each way that the BI could hold, and for
  // none, and the BI's ways only select among them. A lane whose BIs never meet an allocation
  // keeps the last choice alone.
  localparam int unsigned BI_CHOICES = BI_WITH_ALLOC ? LLC_WAYS : 0;
  localparam int unsigned CHOICES = BI_CHOICES + 1;  // BI in way 0 to 7, then no BI

  logic         [CHOICES-1:0] choice_ok;
  llc_way_idx_t [CHOICES-1:0] choice_way;
  llc_way_vec_t [CHOICES-1:0] choice_hot;
  logic         [CHOICES-1:0] choice_victim;
  tag_t         [CHOICES-1:0] choice_victim_tag;
  logic         [CHOICES-1:0] choice_may_alloc;
  logic         [CHOICES-1:0] choice_victim_dirty;
  logic         [CHOICES-1:0] choice_select;
  llc_way_idx_t               alloc_way;
  llc_way_vec_t               alloc_hot;
  logic                       victim_dirty;
  tag_t                       victim_tag;
  logic                       may_alloc;

  for (genvar choice = 0; choice < CHOICES; choice++) begin : g_choice
    llc_way_vec_t choice_pinned;

    assign choice_pinned = pinned | llc_way_vec_t'((choice < BI_CHOICES) ? (1 << choice) : 0);

    rwz_llc_replace u_replace (
        .way_valid   (way_valid),
        .way_pinned  (choice_pinned),
        .plru        (plru),
        .alloc_ok    (choice_ok[choice]),
        .alloc_way   (choice_way[choice]),
        .alloc_hot   (choice_hot[choice]),
        .victim_valid(choice_victim[choice])
    );

    // The victim's tag and dirty bit, and whether the op may allocate, are found per choice, so
    // the BI's ways select them rather than start them.
    always_comb begin
      choice_victim_tag[choice] = '0;
      for (int w = 0; w < LLC_WAYS; w++) begin
        if (choice_hot[choice][w]) begin
          choice_victim_tag[choice] = choice_victim_tag[choice] | entry[w].tag;
        end
      end
    end

    assign choice_victim_dirty[choice] = choice_victim[choice] &&
                                         ((choice_hot[choice] & way_dirty) != '0);
    assign choice_may_alloc[choice] = choice_ok[choice] && !alloc_dis &&
                                      (!choice_victim_dirty[choice] || wb_free);
  end

  if (BI_WITH_ALLOC) begin : g_bi_choice
    assign choice_select = bi_hit ? {1'b0, bi_ways} : {1'b1, llc_way_vec_t'(0)};
  end else begin : g_no_bi_choice
    assign choice_select = 1'b1;
  end

  always_comb begin
    alloc_way    = '0;
    alloc_hot    = '0;
    victim_tag   = '0;
    victim_dirty = 1'b0;
    may_alloc    = 1'b0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      if (choice_select[choice]) begin
        alloc_way    = alloc_way | choice_way[choice];
        alloc_hot    = alloc_hot | choice_hot[choice];
        victim_tag   = victim_tag | choice_victim_tag[choice];
        victim_dirty = victim_dirty | choice_victim_dirty[choice];
        may_alloc    = may_alloc | choice_may_alloc[choice];
      end
    end
  end

  // MAINTENANCE SELECTION
  llc_way_vec_t dirty_open;
  llc_way_vec_t clean_open;
  llc_way_vec_t maint_hot;
  llc_way_vec_t pinned_due;
  llc_way_idx_t maint_way;
  tag_t maint_tag;
  logic maint_write;

  assign dirty_open  = in_range & way_dirty & ~pinned;
  assign clean_open  = (clean_only ? '0 : (in_range & ~way_dirty)) & ~pinned;
  assign maint_hot   = wb_free ? lowest_way(dirty_open) : '0;
  assign maint_way   = way_index(maint_hot);
  assign maint_write = maint_hot != '0;
  assign pinned_due  = in_range & pinned & (clean_only ? way_dirty : '1);

  always_comb begin
    maint_tag = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (maint_hot[w]) begin
        maint_tag = maint_tag | entry[w].tag;
      end
    end
  end

  // OUTCOME
  llc_way_vec_t way_write;  // ways changed, read by the bound checker
  logic plru_write;
  logic alloc;
  llc_way_idx_t own_way;
  logic own_push;
  llc_data_op_t own_op;
  logic victim_push;
  llc_data_op_t victim_op;

  always_comb begin
    way_entry     = entry;
    way_write     = '0;
    plru_write    = 1'b0;
    own_way       = hit ? hit_way : alloc_way;
    alloc         = 1'b0;
    read_hit      = 1'b0;
    revisit       = 1'b0;
    update        = '0;
    count         = '0;
    wb_join_valid = 1'b0;
    own_push      = 1'b0;
    own_op        = '0;
    own_op.line   = {row, own_way};
    own_op.tag    = op_tag;
    own_op.entry  = op_entry;
    own_op.slot   = op_slot;
    hold_valid    = 1'b0;

    if (valid) begin
      case (cls)
        LLC_CLS_READ: begin
          count.hit  = hit;
          count.miss = !hit;
          if (hit) begin
            read_hit        = 1'b1;
            plru_write      = 1'b1;
            own_push        = 1'b1;
            own_op.kind     = LLC_OP_HIT_READ;
            update.hit      = 1'b1;
            update.read_hit = 1'b1;
          end else if (may_alloc) begin
            alloc        = 1'b1;
            plru_write   = 1'b1;
            hold_valid   = 1'b1;
            update.pin   = 1'b1;
            update.fill  = 1'b1;
            update.later = 1'b1;
            for (int w = 0; w < LLC_WAYS; w++) begin
              if (alloc_hot[w]) begin
                way_write[w]       = 1'b1;
                way_entry[w].valid = 1'b1;
                way_entry[w].dirty = 1'b0;
                way_entry[w].tag   = op_tag;
              end
            end
          end
        end

        LLC_CLS_OWNER, LLC_CLS_BYP_WRITE: begin
          count.hit  = hit;
          count.miss = !hit;
          if (hit) begin
            plru_write   = 1'b1;
            hold_valid   = 1'b1;
            way_write    = hit_vec;
            update.hit   = 1'b1;
            update.pin   = 1'b1;
            update.later = 1'b1;
            for (int w = 0; w < LLC_WAYS; w++) begin
              if (hit_vec[w]) begin
                way_entry[w].dirty = 1'b1;
              end
            end
          end
        end

        LLC_CLS_WRITEBACK: begin
          count.hit  = hit;
          count.miss = !hit;
          if (hit) begin
            plru_write      = 1'b1;
            own_push        = 1'b1;
            own_op.kind     = LLC_OP_WRITE;
            way_write       = hit_vec;
            update.hit      = 1'b1;
            update.rel_keep = 1'b1;
            for (int w = 0; w < LLC_WAYS; w++) begin
              if (hit_vec[w]) begin
                way_entry[w].dirty = 1'b1;
              end
            end
          end else if (may_alloc && !line_active) begin
            alloc           = 1'b1;
            plru_write      = 1'b1;
            own_push        = 1'b1;
            own_op.kind     = LLC_OP_WRITE;
            update.rel_keep = 1'b1;
            for (int w = 0; w < LLC_WAYS; w++) begin
              if (alloc_hot[w]) begin
                way_write[w]       = 1'b1;
                way_entry[w].valid = 1'b1;
                way_entry[w].dirty = 1'b1;
                way_entry[w].tag   = op_tag;
              end
            end
          end else begin
            wb_join_valid = 1'b1;
          end
        end

        LLC_CLS_BYP_READ: begin
          count.hit  = hit;
          count.miss = !hit;
          if (hit) begin
            read_hit        = 1'b1;
            plru_write      = 1'b1;
            own_push        = 1'b1;
            own_op.kind     = LLC_OP_HIT_READ;
            update.hit      = 1'b1;
            update.read_hit = 1'b1;
          end
        end

        LLC_CLS_MAINT: begin
          // Clean keeps the line and clears dirty. Clean-invalidate also drops the clean ways.
          revisit = ((dirty_open & ~maint_hot) != '0) || (pinned_due != '0);
          for (int w = 0; w < LLC_WAYS; w++) begin
            if (maint_hot[w]) begin
              way_write[w] = 1'b1;
              if (clean_only) begin
                way_entry[w].dirty = 1'b0;
              end else begin
                way_entry[w] = '0;
              end
            end
            if (clean_open[w]) begin
              way_write[w] = 1'b1;
              way_entry[w] = '0;
            end
          end
        end

        default: begin
        end
      endcase
    end

    // BI of the line in the same set, marked dirty and pinned
    if (bi_hit) begin
      way_write[bi_way]       = 1'b1;
      way_entry[bi_way].dirty = 1'b1;
      update.bi_pin           = 1'b1;
      update.bi_way           = bi_way;
    end

    update.way        = (hit || alloc) ? own_way : '0;
    count.dirty_evict = alloc && victim_dirty;
  end

  // The ops behind on the set add these pins, from a register of their own, since the update's
  // pin fields also fan out across the tracker.
  assign pin_ways = (update.pin ? (hit ? hit_vec : alloc_hot) : '0) | (bi_hit ? bi_ways : '0);

  // PLRU
  llc_plru_t plru_touched;

  assign plru_next = plru_write ? plru_touched : plru;

  rwz_llc_plru_touch u_touch (
      .plru     (plru),
      .way      (own_way),
      .plru_next(plru_touched)
  );

  // VICTIM AND MAINTENANCE SLOT
  // A dirty victim is read to its slot ahead of the op's own data op, so ops on one way run in
  // lookup order.
  assign victim_push = (alloc && victim_dirty) || (valid && (cls == LLC_CLS_MAINT) && maint_write);

  always_comb begin
    victim_op       = '0;
    victim_op.kind  = LLC_OP_VICTIM_READ;
    victim_op.line  = {row, alloc ? alloc_way : maint_way};
    victim_op.tag   = alloc ? victim_tag : maint_tag;
    victim_op.entry = op_entry;
    victim_op.slot  = wb_slot;
  end

  assign wb_take_valid = victim_push;
  assign wb_take.slot  = wb_slot;
  assign wb_take.line  = {alloc ? victim_tag : maint_tag, set, BANK};

  assign wb_join.slot  = op_slot;
  assign wb_join.line  = op_line;

  always_comb begin
    push_valid = '0;
    push       = '0;
    if (victim_push) begin
      push_valid[0] = 1'b1;
      push[0]       = victim_op;
      push_valid[1] = own_push;
      push[1]       = own_op;
    end else begin
      push_valid[0] = own_push;
      push[0]       = own_op;
    end
  end

  // ENTRY PLACES
  assign hold.entry    = op_entry;
  assign hold.set      = set;
  assign hold.way      = own_way;
  assign hold.tag      = op_tag;
  assign hold.fill     = alloc;

  assign bi_hold_valid = bi_hit;
  assign bi_hold.entry = bi_entry;
  assign bi_hold.set   = set;
  assign bi_hold.way   = bi_way;
  assign bi_hold.tag   = bi_tag;
  assign bi_hold.fill  = 1'b0;

endmodule
