// Assertions on the LLC tag path of the snoop-filter pipeline.

// The checker takes whole set states and reads only the LLC fields.
/* verilator lint_off UNUSEDSIGNAL */
module rwz_llc_tag_chk
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic              [                    1:0]               valid_s4,
    input logic              [                    1:0]               park_s4,
    input sf_op_t            [                    1:0]               op_s4,
    input set_write_t        [                    1:0]               write_s4,
    input set_write_t        [          SUBARRAYS-1:0]               fwd_s4,
    input logic              [          SUBARRAYS-1:0]               sub_write_lane,
    input logic                                                      init_wr_q,
    input logic              [          SUBARRAYS-1:0]               llc_tag_wr_en,
    input logic              [          SUBARRAYS-1:0]               llc_plru_wr_en,
    input row_idx_t          [          SUBARRAYS-1:0]               llc_wr_row,
    input llc_tag_codeword_t [          SUBARRAYS-1:0][LLC_WAYS-1:0] llc_tag_wr_data,
    input llc_way_vec_t      [          SUBARRAYS-1:0]               llc_tag_wr_way_mask,
    input logic              [LLC_TAG_ERR_SOURCES-1:0]               pipe_llc_err_valid,
    input llc_err_event_t    [LLC_TAG_ERR_SOURCES-1:0]               pipe_llc_err
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // LINES HELD ONCE PER SET
  logic [SUBARRAYS-1:0] lines_distinct;

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      lines_distinct[sub] = 1'b1;
      for (int w = 0; w < LLC_WAYS; w++) begin
        for (int v = w + 1; v < LLC_WAYS; v++) begin
          if (fwd_s4[sub].state.llc_entry[w].valid && fwd_s4[sub].state.llc_entry[v].valid &&
              (fwd_s4[sub].state.llc_entry[w].tag == fwd_s4[sub].state.llc_entry[v].tag)) begin
            lines_distinct[sub] = 1'b0;
          end
        end
      end
    end
  end

  // Assertions sample the reset in disable iff while the design resets its flops asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    a_llc_one_way_per_line :
    assert property (@(posedge clk) disable iff (!checks_on)
                     fwd_s4[sub].valid && !init_wr_q |-> lines_distinct[sub]);

    // a write leaves S4 of an op that stands, on its own set
    a_llc_write_has_source :
    assert property (@(posedge clk) disable iff (!checks_on)
                     (llc_tag_wr_en[sub] || llc_plru_wr_en[sub]) && !init_wr_q |->
                     fwd_s4[sub].valid && (llc_wr_row[sub] == fwd_s4[sub].set[SET_W-1:1]) &&
                     write_s4[sub_write_lane[sub]].valid && !park_s4[sub_write_lane[sub]]);

    a_llc_write_mask_set :
    assert property (@(posedge clk) disable iff (!checks_on)
                     llc_tag_wr_en[sub] |-> llc_tag_wr_way_mask[sub] != '0);

    a_llc_init_clears :
    assert property (@(posedge clk) disable iff (!checks_on)
                     init_wr_q |-> llc_tag_wr_en[sub] && llc_plru_wr_en[sub] &&
                     (llc_tag_wr_way_mask[sub] == '1) && (llc_tag_wr_data[sub] == '0));
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_llc_parked_writes_nothing :
    assert property (@(posedge clk) disable iff (!checks_on)
                     valid_s4[lane] && park_s4[lane] |->
                     !llc_tag_wr_en[op_s4[lane].line[LINE_SET_LSB]] &&
                     !llc_plru_wr_en[op_s4[lane].line[LINE_SET_LSB]]);

    a_llc_parked_logs_nothing :
    assert property (@(posedge clk) disable iff (!checks_on)
                     valid_s4[lane] && park_s4[lane] |-> pipe_llc_err_valid[2*lane+:2] == '0);
  end

  // REPORTS
  for (genvar source = 0; source < LLC_TAG_ERR_SOURCES; source++) begin : g_report
    a_llc_report_fields :
    assert property (@(posedge clk) disable iff (!checks_on)
                     pipe_llc_err_valid[source] |->
                     (pipe_llc_err[source].count != '0) &&
                     (pipe_llc_err[source].count <= LLC_ERR_COUNT_W'(LLC_WAYS)) &&
                     (pipe_llc_err[source].cls ==
                      ((source % 2 == 0) ? LLC_ERR_TAG_CORRECTED : LLC_ERR_TAG_UNCORRECTED)) &&
                     valid_s4[source/2] && !park_s4[source/2]);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */
