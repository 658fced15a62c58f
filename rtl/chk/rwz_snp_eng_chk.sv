// Assertions on the snoop engine.
module rwz_snp_eng_chk
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    // the checker takes every port of the engine and watches only some of their bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    // disable iff samples the reset that the engine's flops use asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic             trk_snp_alloc_valid,
    input trk_idx_t         trk_snp_alloc_entry,
    input logic             trk_snp_start_valid,
    input snp_start_t       trk_snp_start,
    input logic       [1:0] trk_snp_relseen_valid,
    input trk_vec_t   [1:0] trk_snp_relseen_entries,
    input core_idx_t  [1:0] trk_snp_relseen_core,
    input logic             snp_trk_done_valid,
    input snp_done_t        snp_trk_done,

    input logic      [NUM_CORES-1:0] snp_rtr_snp_valid,
    input core_snp_t [NUM_CORES-1:0] snp_rtr_snp,
    input logic      [NUM_CORES-1:0] rtr_snp_snp_ready,

    input logic      ing_snp_srsp_valid,
    input ing_srsp_t ing_snp_srsp,
    input logic      snp_ing_srsp_ready,

    input logic     snp_mem_ldb_valid,
    input ldb_wr_t  snp_mem_ldb,
    input logic     snp_mem_wb_valid,
    input wb_beat_t snp_mem_wb,
    input logic     mem_snp_wb_ready,

    input logic       snp_err_valid,
    input err_event_t snp_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal, through the bind
    input trk_vec_t done_ready,
    input trk_vec_t done_ready_q,
    input logic     wb_push,
    input trk_vec_t wb_busy,
    // dirty beat and its entry
    input trk_idx_t wb_head_entry
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // SHADOW STATE
  // Built from the ports alone: targets of each start, snoops sent, answers still owed.
  trk_vec_t                     started_q;
  core_vec_t  [TRK_ENTRIES-1:0] targets_q;
  core_vec_t  [TRK_ENTRIES-1:0] sent_q;
  core_vec_t  [TRK_ENTRIES-1:0] owed_q;
  core_vec_t  [TRK_ENTRIES-1:0] relseen_q;
  trk_vec_t                     owner_wait_q;
  core_idx_t  [TRK_ENTRIES-1:0] owner_q;
  trk_vec_t                     owner_snooped_q;
  trk_vec_t                     wb_open_q;  // dirty line half written
  trk_vec_t                     wb_seen_q;
  logic                         wb_middle_q;
  line_addr_t                   wb_line_q;
  logic                         ldb_middle_q;
  trk_idx_t                     ldb_entry_q;

  trk_idx_t                     srsp_entry;
  logic                         srsp_end;
  logic                         srsp_bank_match;
  logic                         srsp_first;
  logic                         srsp_owed;  // snoop sent, answer owed
  logic                         srsp_middle_q;

  assign srsp_entry = ing_snp_srsp.srsp.tag[TRK_W-1:0];
  assign srsp_bank_match = (ing_snp_srsp.srsp.tag[SNP_TAG_W-1-:BANK_W] == BANK);
  assign srsp_end = ing_snp_srsp_valid && snp_ing_srsp_ready && ing_snp_srsp.srsp.last;
  assign srsp_first = ing_snp_srsp_valid && snp_ing_srsp_ready && !srsp_middle_q;
  assign srsp_owed = srsp_bank_match && sent_q[srsp_entry][ing_snp_srsp.core] &&
      owed_q[srsp_entry][ing_snp_srsp.core];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_middle_q <= 1'b0;
    end else if (ing_snp_srsp_valid && snp_ing_srsp_ready) begin
      srsp_middle_q <= !ing_snp_srsp.srsp.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q       <= '0;
      targets_q       <= '0;
      sent_q          <= '0;
      owed_q          <= '0;
      relseen_q       <= '0;
      owner_wait_q    <= '0;
      owner_q         <= '0;
      owner_snooped_q <= '0;
      wb_open_q       <= '0;
      wb_seen_q       <= '0;
      wb_middle_q     <= 1'b0;
      wb_line_q       <= '0;
      ldb_middle_q    <= 1'b0;
      ldb_entry_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snp_rtr_snp_valid[c] && rtr_snp_snp_ready[c]) begin
          sent_q[snp_rtr_snp[c].tag[TRK_W-1:0]][c] <= 1'b1;
        end
      end
      if (srsp_end && srsp_owed) begin
        owed_q[srsp_entry][ing_snp_srsp.core] <= 1'b0;
        if (owner_snooped_q[srsp_entry] && (owner_q[srsp_entry] == ing_snp_srsp.core) &&
            (ing_snp_srsp.srsp.kind == SRSP_RELEASE_PENDING) &&
            !relseen_q[srsp_entry][ing_snp_srsp.core]) begin
          owner_wait_q[srsp_entry] <= 1'b1;
        end
      end
      if (snp_trk_done_valid) begin
        started_q[snp_trk_done.entry] <= 1'b0;
      end
      if (trk_snp_alloc_valid) begin
        relseen_q[trk_snp_alloc_entry] <= '0;
      end
      if (trk_snp_start_valid) begin
        started_q[trk_snp_start.entry]       <= 1'b1;
        targets_q[trk_snp_start.entry]       <= trk_snp_start.targets;
        sent_q[trk_snp_start.entry]          <= '0;
        owed_q[trk_snp_start.entry]          <= trk_snp_start.targets;
        owner_wait_q[trk_snp_start.entry]    <= 1'b0;
        owner_snooped_q[trk_snp_start.entry] <= trk_snp_start.owner_snooped;
        wb_open_q[trk_snp_start.entry]       <= 1'b0;
        wb_seen_q[trk_snp_start.entry]       <= 1'b0;
        owner_q[trk_snp_start.entry]         <= trk_snp_start.owner;
      end
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (trk_snp_relseen_valid[lane] && trk_snp_relseen_entries[lane][e]) begin
            relseen_q[e][trk_snp_relseen_core[lane]] <= 1'b1;
          end
        end
      end
      // beats charged at the buffer
      if (snp_mem_wb_valid && mem_snp_wb_ready) begin
        wb_open_q[wb_head_entry] <= !snp_mem_wb.last;
        wb_seen_q[wb_head_entry] <= 1'b1;
        wb_middle_q <= !snp_mem_wb.last;
        wb_line_q <= snp_mem_wb.line;
      end
      if (snp_mem_ldb_valid) begin
        ldb_middle_q <= !snp_mem_ldb.beat;
        ldb_entry_q  <= snp_mem_ldb.entry;
      end
    end
  end

  // HANDSHAKES
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    snp_valid_held :
    assert property (@(posedge clk) disable iff (!checks_on)
        snp_rtr_snp_valid[c] && !rtr_snp_snp_ready[c] |=>
        snp_rtr_snp_valid[c] && $stable(
        snp_rtr_snp[c]
    ));

    // one snoop per target
    snp_sent_once :
    assert property (@(posedge clk) disable iff (!checks_on)
        snp_rtr_snp_valid[c] && rtr_snp_snp_ready[c] |->
        (snp_rtr_snp[c].tag[SNP_TAG_W-1-:BANK_W] == BANK) &&
        started_q[snp_rtr_snp[c].tag[TRK_W-1:0]] &&
        targets_q[snp_rtr_snp[c].tag[TRK_W-1:0]][c] &&
        !sent_q[snp_rtr_snp[c].tag[TRK_W-1:0]][c]);
  end

  wb_valid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_mem_wb_valid && !mem_snp_wb_ready |=> snp_mem_wb_valid && $stable(
      snp_mem_wb
  ));

  srsp_valid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      ing_snp_srsp_valid && !snp_ing_srsp_ready |=>
      ing_snp_srsp_valid && $stable(
      ing_snp_srsp
  ));

  // BEAT ORDER
  wb_beats_contiguous :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_mem_wb_valid && wb_middle_q |-> snp_mem_wb.last && (snp_mem_wb.line == wb_line_q));

  wb_beat_zero_first :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_mem_wb_valid && !wb_middle_q |-> !snp_mem_wb.last);

  ldb_beats_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_mem_ldb_valid |->
      (snp_mem_ldb.beat == ldb_middle_q) && (!ldb_middle_q || (snp_mem_ldb.entry == ldb_entry_q)));

  // ENTRY BOOKKEEPING
  start_on_idle_entry :
  assert property (@(posedge clk) disable iff (!checks_on)
      trk_snp_start_valid |-> !started_q[trk_snp_start.entry] && (owed_q[trk_snp_start.entry] == '0));

  // the done report follows every owed answer and, for an owner that answered release pending,
  // the release itself
  done_after_answers :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_trk_done_valid |->
      started_q[snp_trk_done.entry] && (owed_q[snp_trk_done.entry] == '0) &&
      (sent_q[snp_trk_done.entry] == targets_q[snp_trk_done.entry]));

  done_after_release :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_trk_done_valid && owner_wait_q[snp_trk_done.entry] |->
      relseen_q[snp_trk_done.entry][owner_q[snp_trk_done.entry]]);

  // the registered ready vector never offers an entry that is not ready in the pick cycle
  done_ready_current :
  assert property (@(posedge clk) disable iff (!checks_on) (done_ready_q & ~done_ready) == '0);

  done_data_written :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_trk_done_valid |->
      !wb_open_q[snp_trk_done.entry] && (snp_trk_done.dirty == wb_seen_q[snp_trk_done.entry]));

  // each answer counted once
  unexpected_answer_logged :
  assert property (@(posedge clk) disable iff (!checks_on) srsp_first && !srsp_owed |=> snp_err_valid);

  owed_answer_not_logged :
  assert property (@(posedge clk) disable iff (!checks_on) srsp_first && srsp_owed |=> !snp_err_valid);

  // line-data write one cycle later
  unexpected_answer_dropped :
  assert property (@(posedge clk) disable iff (!checks_on)
      ing_snp_srsp_valid && snp_ing_srsp_ready && !srsp_middle_q && !srsp_owed |->
      !wb_push ##1 !snp_mem_ldb_valid);

  // done after dirty beats leave
  done_after_wb_drained :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_trk_done_valid |-> !wb_busy[snp_trk_done.entry]);

  err_count_one :
  assert property (@(posedge clk) disable iff (!checks_on) snp_err_valid |-> snp_err.count == 1);

  err_class :
  assert property (@(posedge clk) disable iff (!checks_on)
      snp_err_valid |-> snp_err.cls == ERR_PROTOCOL);

endmodule
