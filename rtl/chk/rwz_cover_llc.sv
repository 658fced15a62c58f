// Cover points of one bank's LLC slice.
module rwz_cover_llc
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S3 DECISION, per lane
    input logic         [1:0] decide_valid,         // the lookup stands
    input llc_cls_e     [1:0] decide_cls,
    input llc_way_vec_t [1:0] decide_hit_vec,
    input llc_way_vec_t [1:0] decide_pinned,
    input llc_way_vec_t [1:0] decide_in_range,
    input llc_way_vec_t [1:0] decide_dirty,
    input logic         [1:0] decide_line_active,
    input logic         [1:0] decide_alloc_ok,      // some way is not pinned
    input logic         [1:0] decide_victim_dirty,
    input logic         [1:0] decide_wb_free,
    input logic         [1:0] decide_bi_valid,
    input llc_way_vec_t [1:0] decide_bi_hit_vec,
    input logic         [1:0] decide_maint_write,
    input logic               clean_only,
    input logic               alloc_dis,

    // TRAFFIC LANE S3
    input logic     traffic_valid_s3,
    input op_kind_e traffic_kind_s3,

    // BYPASS WRITE BEATS
    input logic                  byp_beat_take,
    input logic                  byp_beat_last,
    input logic                  byp_beat_keep,  // the piece hit
    input logic [AXI_STRB_W-1:0] byp_beat_strb,

    // DATA SUB-ARRAYS
    input logic          [SUBARRAYS-1:0] data_write_issue,
    input llc_op_e       [SUBARRAYS-1:0] data_write_kind,
    input llc_line_idx_t [SUBARRAYS-1:0] data_write_line,
    input logic          [SUBARRAYS-1:0] data_write_fill_err,
    input logic          [SUBARRAYS-1:0] data_rewrite,            // scrub or merge write from R
    input llc_line_idx_t [SUBARRAYS-1:0] data_rewrite_line,
    input logic          [SUBARRAYS-1:0] data_scrub_pending,      // R holds a scrub still to write
    input logic          [SUBARRAYS-1:0] data_scrub_skip,
    input logic          [SUBARRAYS-1:0] data_read_first,         // first cycle of a read in R
    input llc_op_e       [SUBARRAYS-1:0] data_read_kind,
    input llc_line_idx_t [SUBARRAYS-1:0] data_read_line,
    input llc_word_vec_t [SUBARRAYS-1:0] data_read_uncorrectable
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  localparam int unsigned TRAFFIC = 0;
  localparam int unsigned SECOND = 1;

  /* verilator lint_off SYNCASYNCNET */

  // LOOKUP CLASSES
  logic [1:0] hit;
  logic [1:0] read;
  logic [1:0] owner;
  logic [1:0] comp;
  logic [1:0] write_back;
  logic [1:0] evict;
  logic [1:0] byp_read;
  logic [1:0] maint;
  logic [1:0] bi;
  logic [1:0] bi_hit;
  logic [1:0] alloc_try;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      hit[lane] = decide_hit_vec[lane] != '0;
      read[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_READ);
      owner[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_OWNER);
      comp[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_COMP);
      write_back[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_WRITEBACK);
      evict[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_EVICT);
      byp_read[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_BYP_READ);
      maint[lane] = decide_valid[lane] && (decide_cls[lane] == LLC_CLS_MAINT);
      bi[lane] = decide_valid[lane] && decide_bi_valid[lane];
      bi_hit[lane] = decide_bi_hit_vec[lane] != '0;
      alloc_try[lane]  = (read[lane] && !hit[lane]) ||
          (write_back[lane] && !hit[lane] && !decide_line_active[lane]);
    end
  end

  // OUTCOME ROWS, HIT AND MISS
  cover_llc_read_hit :
  cover property (@(posedge clk) disable iff (!checks_on) read[TRAFFIC] && hit[TRAFFIC]);
  cover_llc_read_miss :
  cover property (@(posedge clk) disable iff (!checks_on) read[TRAFFIC] && !hit[TRAFFIC]);
  cover_llc_owner_hit :
  cover property (@(posedge clk) disable iff (!checks_on) owner[TRAFFIC] && hit[TRAFFIC]);
  cover_llc_owner_miss :
  cover property (@(posedge clk) disable iff (!checks_on) owner[TRAFFIC] && !hit[TRAFFIC]);
  cover_llc_comp_hit :
  cover property (@(posedge clk) disable iff (!checks_on) comp[TRAFFIC] && hit[TRAFFIC]);
  cover_llc_comp_miss :
  cover property (@(posedge clk) disable iff (!checks_on) comp[TRAFFIC] && !hit[TRAFFIC]);
  cover_llc_write_back_hit :
  cover property (@(posedge clk) disable iff (!checks_on) (write_back & hit) != '0);
  cover_llc_write_back_miss_alloc :
  cover property (@(posedge clk) disable iff (!checks_on)
      !alloc_dis && ((write_back & ~hit & ~decide_line_active & decide_alloc_ok &
                      (~decide_victim_dirty | decide_wb_free)) != '0));
  cover_llc_write_back_miss_line_active :
  cover property (@(posedge clk) disable iff (!checks_on) (write_back & ~hit & decide_line_active) != '0);
  cover_llc_evict_hit :
  cover property (@(posedge clk) disable iff (!checks_on) (evict & hit) != '0);
  cover_llc_evict_miss :
  cover property (@(posedge clk) disable iff (!checks_on) (evict & ~hit) != '0);
  cover_llc_victim_bi_hit :
  cover property (@(posedge clk) disable iff (!checks_on) bi[TRAFFIC] && bi_hit[TRAFFIC]);
  cover_llc_victim_bi_miss :
  cover property (@(posedge clk) disable iff (!checks_on) bi[TRAFFIC] && !bi_hit[TRAFFIC]);
  cover_llc_sweep_bi_hit :
  cover property (@(posedge clk) disable iff (!checks_on) bi[SECOND] && bi_hit[SECOND]);
  cover_llc_sweep_bi_miss :
  cover property (@(posedge clk) disable iff (!checks_on) bi[SECOND] && !bi_hit[SECOND]);
  cover_llc_byp_read_hit :
  cover property (@(posedge clk) disable iff (!checks_on) byp_read[TRAFFIC] && hit[TRAFFIC]);
  cover_llc_byp_read_miss :
  cover property (@(posedge clk) disable iff (!checks_on) byp_read[TRAFFIC] && !hit[TRAFFIC]);

  // Hit and strobes of a bypass write piece are seen together only on its data beats, which come in
  // order from one writer.
  logic byp_first_full_q;
  logic byp_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_first_full_q <= 1'b0;
    end else if (byp_beat_take && !byp_beat_last) begin
      byp_first_full_q <= &byp_beat_strb;
    end
  end

  assign byp_full = byp_first_full_q && (&byp_beat_strb);

  cover_llc_byp_write_partial_hit :
  cover property (@(posedge clk) disable iff (!checks_on)
      byp_beat_take && byp_beat_last && byp_beat_keep && !byp_full);
  cover_llc_byp_write_partial_miss :
  cover property (@(posedge clk) disable iff (!checks_on)
      byp_beat_take && byp_beat_last && !byp_beat_keep && !byp_full);
  cover_llc_byp_write_full_hit :
  cover property (@(posedge clk) disable iff (!checks_on)
      byp_beat_take && byp_beat_last && byp_beat_keep && byp_full);
  cover_llc_byp_write_full_miss :
  cover property (@(posedge clk) disable iff (!checks_on)
      byp_beat_take && byp_beat_last && !byp_beat_keep && byp_full);

  // maintenance passes
  logic [1:0] range_dirty;
  logic [1:0] range_clean;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      range_dirty[lane] = (decide_in_range[lane] & decide_dirty[lane] & ~decide_pinned[lane]) != '0;
      range_clean[lane] = (decide_in_range[lane] & ~decide_dirty[lane] & ~decide_pinned[lane]) != '0;
    end
  end

  cover_llc_maint_clean_dirty :
  cover property (@(posedge clk) disable iff (!checks_on)
      maint[SECOND] && clean_only && decide_maint_write[SECOND]);
  cover_llc_maint_clean_clean :
  cover property (@(posedge clk) disable iff (!checks_on)
      maint[SECOND] && clean_only && range_clean[SECOND] && !range_dirty[SECOND]);
  cover_llc_maint_clean_inv_dirty :
  cover property (@(posedge clk) disable iff (!checks_on)
      maint[SECOND] && !clean_only && decide_maint_write[SECOND]);
  cover_llc_maint_clean_inv_clean :
  cover property (@(posedge clk) disable iff (!checks_on) maint[SECOND] && !clean_only && range_clean[SECOND]);
  cover_llc_maint_miss :
  cover property (@(posedge clk) disable iff (!checks_on) maint[SECOND] && (decide_in_range[SECOND] == '0));

  // ALLOCATION REFUSED
  cover_llc_refused_all_pinned :
  cover property (@(posedge clk) disable iff (!checks_on) (alloc_try & ~decide_alloc_ok) != '0);
  cover_llc_refused_disabled :
  cover property (@(posedge clk) disable iff (!checks_on) alloc_dis && ((alloc_try & decide_alloc_ok) != '0));
  cover_llc_refused_no_wb_slot :
  cover property (@(posedge clk) disable iff (!checks_on)
      !alloc_dis && ((alloc_try & decide_alloc_ok & decide_victim_dirty & ~decide_wb_free) != '0));

  // PINNED WAYS
  logic [1:0] release_on_pin;
  logic [1:0] maint_on_pin;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      release_on_pin[lane] = write_back[lane] && ((decide_hit_vec[lane] & decide_pinned[lane]) != '0);
      maint_on_pin[lane] = maint[lane] &&
          ((decide_in_range[lane] & decide_pinned[lane] & (clean_only ? decide_dirty[lane] : '1)) != '0);
    end
  end

  cover_llc_pinned_way_own_release :
  cover property (@(posedge clk) disable iff (!checks_on) release_on_pin != '0);
  cover_llc_pinned_way_maint_pass :
  cover property (@(posedge clk) disable iff (!checks_on) maint_on_pin != '0);

  // DATA ERRORS
  // A line filled from an errored R is marked until another write reaches it, so a hit read that finds
  // every word uncorrectable on a marked line is the errored fill read back.
  logic [SUBARRAYS-1:0][LLC_LINES_PER_SUBARRAY-1:0] fill_err_q;
  logic [SUBARRAYS-1:0]                             errored_fill_hit;
  logic [SUBARRAYS-1:0]                             scrub_skipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_err_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        if (data_rewrite[sub]) begin
          fill_err_q[sub][data_rewrite_line[sub]] <= 1'b0;
        end
        if (data_write_issue[sub]) begin
          fill_err_q[sub][data_write_line[sub]] <=
              (data_write_kind[sub] == LLC_OP_FILL) && data_write_fill_err[sub];
        end
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      errored_fill_hit[sub] = data_read_first[sub] && (data_read_kind[sub] == LLC_OP_HIT_READ) &&
          fill_err_q[sub][data_read_line[sub]] && (&data_read_uncorrectable[sub]);
      scrub_skipped[sub] = data_scrub_pending[sub] && data_scrub_skip[sub];
    end
  end

  cover_llc_errored_fill_hit :
  cover property (@(posedge clk) disable iff (!checks_on) errored_fill_hit != '0);
  cover_llc_scrub_skipped_younger_write :
  cover property (@(posedge clk) disable iff (!checks_on) scrub_skipped != '0);

  // UNREACHABLE ARMS
  // Stage A puts only requests, bypass pieces and releases into the traffic lane, so its S3 holds a
  // sweep pass only in a register that has carried no op since power-up.
  a_traffic_lane_never_sweeps :
  assert property (@(posedge clk) disable iff (!checks_on) traffic_valid_s3 |-> traffic_kind_s3 != OP_SWP);

  /* verilator lint_on SYNCASYNCNET */

endmodule
