// Assertions on the S3 LLC decision of a lane.

// The checker takes whole port structs and reads only the fields that its properties need.
/* verilator lint_off UNUSEDSIGNAL */
module rwz_llc_decide_chk
  import rwz_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 valid,
    input llc_cls_e                             cls,
    input line_addr_t                           op_line,
    input llc_way_vec_t                         hit_vec,
    input logic                                 bi_valid,
    input tag_t                                 bi_tag,
    input llc_way_vec_t                         bi_ways,
    input llc_entry_t     [       LLC_WAYS-1:0] entry,
    input llc_way_vec_t                         pinned,
    input llc_way_vec_t                         way_write,
    input llc_entry_t     [       LLC_WAYS-1:0] way_entry,
    input llc_update_t                          update,
    input logic                                 wb_take_valid,
    input logic                                 hold_valid,
    input llc_data_hold_t                       hold,
    input logic           [LLC_POOL_OP_MAX-1:0] push_valid,
    input llc_data_op_t   [LLC_POOL_OP_MAX-1:0] push
);

  // ASSERTION ARMING
  // The start state is random, so no assertion samples before the first reset.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  function automatic logic distinct_lines(llc_entry_t [LLC_WAYS-1:0] ways);
    logic distinct;
    distinct = 1'b1;
    for (int a = 0; a < LLC_WAYS; a++) begin
      for (int b = a + 1; b < LLC_WAYS; b++) begin
        if (ways[a].valid && ways[b].valid && (ways[a].tag == ways[b].tag)) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  // Only the BI's way and the way that the op's own line already holds may be written while
  // pinned. Any other write of a pinned way is a victim, a fill or a maintenance change.
  llc_way_vec_t pinned_allowed;
  llc_way_vec_t holds;
  llc_way_vec_t bi_holds;

  always_comb begin
    pinned_allowed = '0;
    if (update.bi_pin) begin
      pinned_allowed[update.bi_way] = 1'b1;
    end
    if (update.hit) begin
      pinned_allowed[update.way] = 1'b1;
    end
    for (int w = 0; w < LLC_WAYS; w++) begin
      holds[w] = entry[w].valid && (entry[w].tag == op_line[LINE_ADDR_W-1:LINE_TAG_LSB]);
      bi_holds[w] = entry[w].valid && (entry[w].tag == bi_tag);
    end
  end

  // PINS
  a_pinned_way_untouched :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid |-> ((way_write & pinned & ~pinned_allowed) == '0));

  a_alloc_not_bi_way :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid && update.bi_pin && (update.fill || (update.rel_keep && !update.hit))) |->
                   (update.way != update.bi_way));

  // A miss never allocates a pinned way nor reads one out as its victim, and a maintenance pass
  // changes no pinned way but the BI's.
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

  a_pinned_not_victim :
  assert property (@(posedge clk) disable iff (!checks_on)
                   valid |-> (!allocated || !pinned[update.way]) && ((victim_read & pinned) == '0));

  a_maint_keeps_pinned :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid && (cls == LLC_CLS_MAINT)) |-> ((way_write & pinned & ~bi_allowed) == '0));

  a_fill_not_pinned :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid && hold_valid && hold.fill) |-> !pinned[hold.way]);

  // LINES
  // The early compare of the lane must agree with the merged ways that the decision sees.
  a_early_compare :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid && (cls != LLC_CLS_MAINT) && (cls != LLC_CLS_NONE)) |-> (hit_vec == holds));

  a_bi_compare :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid && bi_valid) |-> (bi_ways == bi_holds));

  a_one_way_per_line :
  assert property (@(posedge clk) disable iff (!checks_on) (valid && distinct_lines(
      entry
  )) |-> distinct_lines(
      way_entry
  ));

  // PUSHES AND SLOTS
  a_push_first_port :
  assert property (@(posedge clk) disable iff (!checks_on) push_valid != 2'b10);

  a_nothing_when_parked :
  assert property (@(posedge clk) disable iff (!checks_on)
                   !valid |-> ((way_write == '0) && !wb_take_valid && !hold_valid &&
                               (push_valid == '0)));

  a_maintenance_no_place :
  assert property (@(posedge clk) disable iff (!checks_on)
                   (valid && (cls == LLC_CLS_MAINT)) |-> !hold_valid);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
