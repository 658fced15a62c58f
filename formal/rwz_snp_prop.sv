// Snoop engine proof properties, each a clocked assertion of one expression.
module rwz_snp_prop
  import rwz_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          trk_snp_start_valid,
    input snp_start_t                    trk_snp_start,
    input logic                          snp_trk_done_valid,
    input snp_done_t                     snp_trk_done,
    input logic      [NUM_CORES-1:0]     snp_rtr_snp_valid,
    input core_snp_t [NUM_CORES-1:0]     snp_rtr_snp,
    input logic      [NUM_CORES-1:0]     rtr_snp_snp_ready,
    input logic                          srsp_end,
    input logic                          srsp_expected,
    input trk_idx_t                      srsp_entry,
    input core_idx_t                     srsp_core
);

  typedef core_vec_t [TRK_ENTRIES-1:0] entry_cores_t;

  // SENT, COUNTED AND OPEN PER START
  entry_cores_t target_q;
  entry_cores_t sent_q;
  entry_cores_t counted_q;
  trk_vec_t     open_q;
  entry_cores_t sent_now;
  entry_cores_t counted_now;
  trk_vec_t     start_now;
  trk_vec_t     done_now;

  always_comb begin
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      start_now[e] = trk_snp_start_valid && (trk_snp_start.entry == TRK_W'(e));
      done_now[e] = snp_trk_done_valid && (snp_trk_done.entry == TRK_W'(e));
      for (int c = 0; c < NUM_CORES; c++) begin
        sent_now[e][c] = snp_rtr_snp_valid[c] && rtr_snp_snp_ready[c]
                      && (snp_rtr_snp[c].tag[TRK_W-1:0] == TRK_W'(e));
        counted_now[e][c] = srsp_end && srsp_expected && (srsp_entry == TRK_W'(e))
                         && (srsp_core == core_idx_t'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      sent_q <= '0;
      counted_q <= '0;
    end else begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        if (start_now[e]) begin
          target_q[e] <= trk_snp_start.targets;
          sent_q[e] <= '0;
          counted_q[e] <= '0;
          open_q[e] <= 1'b1;
        end else begin
          sent_q[e] <= sent_q[e] | sent_now[e];
          counted_q[e] <= counted_q[e] | counted_now[e];
          if (done_now[e]) begin
            open_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  logic send_wrong;
  logic count_wrong;
  logic done_wrong;

  always_comb begin
    send_wrong = 1'b0;
    count_wrong = 1'b0;
    done_wrong = 1'b0;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      if ((sent_now[e] & ~({NUM_CORES{open_q[e]}} & target_q[e] & ~sent_q[e])) != '0) begin
        send_wrong = 1'b1;
      end
      if ((counted_now[e] & ~(sent_q[e] & ~counted_q[e])) != '0) begin
        count_wrong = 1'b1;
      end
      if (done_now[e] && !(open_q[e] && (counted_q[e] == target_q[e]))) begin
        done_wrong = 1'b1;
      end
    end
  end

  // EVERY SNOOP SENT ONCE, ANSWERED AND COUNTED ONCE
  p_send_once :
  assert property (@(posedge clk) !rst_n || !send_wrong);
  p_count_once :
  assert property (@(posedge clk) !rst_n || !count_wrong);
  p_done_after_all :
  assert property (@(posedge clk) !rst_n || !done_wrong);

  // COVER
  // A start with two targets reaches its done, so the proof does not pass for want of answers.
  logic done_two_targets;

  always_comb begin
    done_two_targets = 1'b0;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      if (done_now[e] && ($countones(target_q[e]) > 1)) begin
        done_two_targets = 1'b1;
      end
    end
  end

  c_done_two_targets :
  cover property (@(posedge clk) rst_n && done_two_targets);

endmodule
