// Proof environment of the LLC decision: a line keeps one way, and pinned ways keep their lines.
module rwz_llc_decide_env
  import rwz_pkg::*;
(
    input logic                        clk,
    input logic                        valid,
    input llc_cls_e                    cls,
    input trk_idx_t                    op_entry,
    input line_addr_t                  op_line,
    input wb_slot_t                    op_slot,
    input logic                        clean_only,
    input page_t                       range_base,
    input page_t                       range_limit,
    input logic                        bi_valid,
    input tag_t                        bi_tag,
    input trk_idx_t                    bi_entry,
    input llc_entry_t   [LLC_WAYS-1:0] entry,
    input llc_plru_t                   plru,
    input llc_way_vec_t                pinned,
    input logic                        line_active,
    input logic                        alloc_dis,
    input logic                        wb_free,
    input wb_slot_t                    wb_slot
);

  llc_way_vec_t hit_vec;
  llc_way_vec_t in_range;
  llc_way_vec_t bi_ways;
  llc_entry_t [LLC_WAYS-1:0] way_entry;
  llc_plru_t plru_next;
  logic read_hit;
  llc_update_t update;
  llc_way_vec_t pin_ways;
  llc_count_t count;
  logic revisit;
  logic wb_take_valid;
  wb_take_t wb_take;
  logic wb_join_valid;
  wb_join_t wb_join;
  logic hold_valid;
  llc_data_hold_t hold;
  logic bi_hold_valid;
  llc_data_hold_t bi_hold;
  logic [LLC_POOL_OP_MAX-1:0] push_valid;
  llc_data_op_t [LLC_POOL_OP_MAX-1:0] push;

  rwz_llc_decide u_decide (
      .valid        (valid),
      .cls          (cls),
      .op_entry     (op_entry),
      .op_line      (op_line),
      .op_slot      (op_slot),
      .clean_only   (clean_only),
      .bi_valid     (bi_valid),
      .bi_tag       (bi_tag),
      .bi_ways      (bi_ways),
      .bi_entry     (bi_entry),
      .hit_vec      (hit_vec),
      .in_range     (in_range),
      .entry        (entry),
      .plru         (plru),
      .pinned       (pinned),
      .line_active  (line_active),
      .alloc_dis    (alloc_dis),
      .wb_free      (wb_free),
      .wb_slot      (wb_slot),
      .way_entry    (way_entry),
      .plru_next    (plru_next),
      .read_hit     (read_hit),
      .update       (update),
      .pin_ways     (pin_ways),
      .count        (count),
      .revisit      (revisit),
      .wb_take_valid(wb_take_valid),
      .wb_take      (wb_take),
      .wb_join_valid(wb_join_valid),
      .wb_join      (wb_join),
      .hold_valid   (hold_valid),
      .hold         (hold),
      .bi_hold_valid(bi_hold_valid),
      .bi_hold      (bi_hold),
      .push_valid   (push_valid),
      .push         (push)
  );

  function automatic logic lines_distinct(input llc_entry_t [LLC_WAYS-1:0] ways);
    logic distinct;
    distinct = 1'b1;
    for (int w = 0; w < LLC_WAYS; w++) begin
      for (int v = w + 1; v < LLC_WAYS; v++) begin
        if (ways[w].valid && ways[v].valid && (ways[w].tag == ways[v].tag)) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  // LANE COMPARE
  // The lane compares the op's line and the BI's on the same ways, and the BI is of another line of
  // the set.
  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      page_t page;
      page = page_t'({entry[w].tag, op_line[LINE_TAG_LSB-1:0]} >> (PAGE_LSB - LINE_OFFSET_W));
      hit_vec[w] = entry[w].valid && (entry[w].tag == op_line[LINE_ADDR_W-1:LINE_TAG_LSB]);
      in_range[w] = entry[w].valid && (page >= range_base) && (page <= range_limit);
      bi_ways[w] = entry[w].valid && (entry[w].tag == bi_tag);
    end
  end

  a_lines_distinct :
  assume property (@(posedge clk) lines_distinct(entry));
  a_bi_other_line :
  assume property (@(posedge clk) !bi_valid || (bi_tag != op_line[LINE_ADDR_W-1:LINE_TAG_LSB]));

  // CHANGED WAYS
  // Only the BI's way and a way that already holds the op's line may change while pinned.
  llc_way_vec_t changed;
  llc_way_vec_t allowed;

  always_comb begin
    allowed = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      changed[w] = (way_entry[w] != entry[w]) && (way_entry[w].valid || entry[w].valid);
    end
    if (update.bi_pin) begin
      allowed[update.bi_way] = 1'b1;
    end
    allowed = allowed | hit_vec;
  end

  p_one_way_per_line :
  assert property (@(posedge clk) lines_distinct(way_entry));
  p_pinned_kept :
  assert property (@(posedge clk) (changed & pinned & ~allowed) == '0);
  p_alloc_not_bi_way :
  assert property (@(posedge clk) !(update.bi_pin && (update.fill || (update.rel_keep && !update.hit)))
      || (update.way != update.bi_way));
  p_parked_changes_nothing :
  assert property (@(posedge clk) valid || ((changed == '0) && !wb_take_valid && !wb_join_valid
      && !hold_valid && !bi_hold_valid && (push_valid == '0)));
  p_pin_ways :
  assert property (@(posedge clk) pin_ways ==
      ((update.pin ? llc_way_vec_t'(1 << update.way) : '0) |
       (update.bi_pin ? llc_way_vec_t'(1 << update.bi_way) : '0)));
  p_dirty_victim_has_slot :
  assert property (@(posedge clk) !wb_take_valid || wb_free);

  // VICTIMS AND MAINTENANCE
  // p_pinned_kept lets a way that holds the op's line change, so these say outright that a pinned way is
  // never a miss's victim nor read out as one, and that a maintenance pass changes no pinned way but the
  // BI's, whatever its line.
  logic allocated;
  llc_way_vec_t victim_read;
  llc_way_vec_t bi_allowed;

  assign allocated = update.fill || (update.rel_keep && !update.hit);

  always_comb begin
    victim_read = '0;
    bi_allowed  = '0;
    for (int port = 0; port < LLC_POOL_OP_MAX; port++) begin
      if (push_valid[port] && (push[port].kind == LLC_OP_VICTIM_READ)) begin
        victim_read[push[port].line[LLC_WAY_W-1:0]] = 1'b1;
      end
    end
    if (update.bi_pin) begin
      bi_allowed[update.bi_way] = 1'b1;
    end
  end

  p_pinned_not_victim :
  assert property (@(posedge clk) (!allocated || !pinned[update.way]) && ((victim_read & pinned) == '0));
  p_maint_keeps_pinned :
  assert property (@(posedge clk) !(valid && (cls == LLC_CLS_MAINT))
      || ((changed & pinned & ~bi_allowed) == '0));

endmodule
