// Proof environment of one snoop engine: tracker starts and core answers, as assumptions.
module rwz_snp_env
  import rwz_pkg::*;
(
    input logic clk,

    // TRACKER
    input logic            alloc_valid,
    input trk_idx_t        alloc_entry,
    input logic            start_valid,
    input snp_start_t      start,
    input logic      [1:0] relseen_valid,
    input trk_vec_t  [1:0] relseen_entries,
    input core_idx_t [1:0] relseen_core,

    // CORES AND MEMORY
    input core_vec_t snp_ready,
    input logic      srsp_valid,
    input ing_srsp_t srsp,
    input logic      wb_ready
);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ENGINE
  logic                          done_valid;
  snp_done_t                     done;
  logic      [NUM_CORES-1:0]     snp_valid;
  core_snp_t [NUM_CORES-1:0]     snp;
  logic                          srsp_ready;
  logic                          ldb_valid;
  ldb_wr_t                       ldb;
  logic                          wb_valid;
  wb_beat_t                      wb;
  logic                          err_valid;
  err_event_t                    err;

  rwz_snp_eng #(
      .BANK('0)
  ) u_snp_eng (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_snp_alloc_valid    (alloc_valid),
      .trk_snp_alloc_entry    (alloc_entry),
      .trk_snp_start_valid    (start_valid),
      .trk_snp_start          (start),
      .trk_snp_relseen_valid  (relseen_valid),
      .trk_snp_relseen_entries(relseen_entries),
      .trk_snp_relseen_core   (relseen_core),
      .snp_trk_done_valid     (done_valid),
      .snp_trk_done           (done),
      .snp_rtr_snp_valid      (snp_valid),
      .snp_rtr_snp            (snp),
      .rtr_snp_snp_ready      (snp_ready),
      .ing_snp_srsp_valid     (srsp_valid),
      .ing_snp_srsp           (srsp),
      .snp_ing_srsp_ready     (srsp_ready),
      .snp_mem_ldb_valid      (ldb_valid),
      .snp_mem_ldb            (ldb),
      .snp_mem_wb_valid       (wb_valid),
      .snp_mem_wb             (wb),
      .mem_snp_wb_ready       (wb_ready),
      .snp_err_valid          (err_valid),
      .snp_err                (err)
  );

  // TRACKER RULES
  // An entry is started at most once until its done, with at least one target.
  trk_vec_t busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        if (start_valid && (start.entry == TRK_W'(e))) begin
          busy_q[e] <= 1'b1;
        end else if (done_valid && (done.entry == TRK_W'(e))) begin
          busy_q[e] <= 1'b0;
        end
      end
    end
  end

  a_start_idle :
  assume property (@(posedge clk) !start_valid || (!busy_q[start.entry] && (start.targets != '0)));
  a_alloc_idle :
  assume property (@(posedge clk) !alloc_valid || !busy_q[alloc_entry]);
  a_quiet_in_reset :
  assume property (@(posedge clk) rst_n || !(start_valid || alloc_valid || srsp_valid));

  // ANSWER FRAMING
  // Cores may answer anything, even twice or unasked, but a data answer is two beats in a row
  // to this bank and every other answer is one.
  logic      second_q;
  ing_srsp_t first_q;
  logic      data_kind;

  assign data_kind = (srsp.srsp.kind == SRSP_DATA_SHARED) || (srsp.srsp.kind == SRSP_DATA_INVALID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (srsp_valid && srsp_ready) begin
      second_q <= !srsp.srsp.last;
      first_q  <= srsp;
    end
  end

  a_bank :
  assume property (@(posedge clk) srsp.srsp.tag[SNP_TAG_W-1-:BANK_W] == '0);
  a_last :
  assume property (@(posedge clk) srsp.srsp.last == (second_q || !data_kind));
  a_second_beat :
  assume property (@(posedge clk) !second_q || (srsp_valid && (srsp.core == first_q.core)
      && (srsp.srsp.tag == first_q.srsp.tag) && (srsp.srsp.kind == first_q.srsp.kind)
      && (srsp.srsp.dirty == first_q.srsp.dirty)));

endmodule
