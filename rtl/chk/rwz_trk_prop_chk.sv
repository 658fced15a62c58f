// Simulation form of the tracker proof properties.
module rwz_trk_prop_chk
  import rwz_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [TRK_GENERAL-1:0] waiting_entries,
    input logic [TRK_GENERAL-1:0] parked_entries,
    input logic [TRK_GENERAL-1:0] request_active,
    input logic [TRK_GENERAL-1:0] byp_q,
    input logic [TRK_GENERAL-1:0] alloc_onehot,
    input logic [TRK_GENERAL-1:0] activate_onehot,
    input logic [TRK_GENERAL-1:0] free_onehot,
    input line_addr_t             entry_line       [TRK_ENTRIES],
    input logic                   trk_rtr_rsp_valid,
    // response entry only
    /* verilator lint_off UNUSEDSIGNAL */
    input rtr_rsp_req_t           trk_rtr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   rtr_trk_rsp_ready,
    input logic [TRK_GENERAL-1:0] older          [TRK_GENERAL],
    input logic [TRK_GENERAL-1:0] rsp_taken_q,
    input logic [TRK_GENERAL-1:0] free_pending,
    input logic                   trk_byp_wr_go_valid,
    // only the entries of the write go and of the queued reads are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input byp_go_t                trk_byp_wr_go,
    input mem_rd_req_t            read_slot      [2],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TRK_GENERAL-1:0] mem_busy_q,
    input logic [TRK_GENERAL-1:0] sweep_bi,
    input logic [TRK_GENERAL-1:0] byp_write_q,
    input logic [TRK_GENERAL-1:0] snp_busy_q,
    input logic [TRK_GENERAL-1:0] read_s3_q,
    input logic [TRK_GENERAL-1:0] read_wanted_q,
    input logic [            1:0] read_count,
    input logic                   read_head,
    input logic                   read_tail,
    input logic [TRK_BI_RESERVED-1:0] bi_active,
    input logic [TRK_GENERAL-1:0] ready_q,
    input logic [TRK_GENERAL-1:0] bi_wait_q,
    input logic [TRK_GENERAL-1:0] replay_onehot,
    input logic                   line_free_pending,
    input line_addr_t             line_free,
    input logic                   bi_free_pending,
    input line_addr_t             bi_free_line,
    input logic [TRK_BI_RESERVED-1:0] bi_start_q,
    input logic [TRK_BI_RESERVED-1:0] bi_start_candidates,
    input logic [1:0]             bi_holders     [TRK_BI_RESERVED]
);

  // ASSERTION ARMING
  // The start state is random, so no assertion samples before the first reset.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned GENERAL = TRK_GENERAL;

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t live;
  gen_vec_t pending;

  assign live    = waiting_entries | parked_entries | request_active;
  assign pending = waiting_entries | parked_entries;

  // ADMISSION ORDER
  // Row i holds the entries admitted before entry i and not freed since, kept apart from the
  // tracker's own age matrix.
  gen_vec_t before_q[GENERAL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < GENERAL; i++) begin
        before_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < GENERAL; i++) begin
        if (alloc_onehot[i]) begin
          before_q[i] <= live & ~free_onehot;
        end else begin
          before_q[i] <= before_q[i] & ~free_onehot & ~alloc_onehot;
        end
      end
    end
  end

  // RESPONSES PER ADMISSION
  gen_vec_t answered_q;
  gen_vec_t rsp_onehot;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      rsp_onehot[i] = trk_rtr_rsp_valid && rtr_trk_rsp_ready && (trk_rtr_rsp.entry == TRK_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= (answered_q | rsp_onehot) & ~alloc_onehot;
    end
  end

  // SAME-LINE PAIRS
  gen_vec_t same_line[GENERAL];

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      for (int j = 0; j < GENERAL; j++) begin
        same_line[i][j] = (i != j) && (entry_line[i] == entry_line[j]);
      end
    end
  end

  for (genvar i = 0; i < GENERAL; i++) begin : g_entry
    // HAZARD ORDERING
    a_order :
    assert property (@(posedge clk) disable iff (!checks_on)
        activate_onehot[i] |-> (before_q[i] & pending & same_line[i]) == '0);
    a_piece_order :
    assert property (@(posedge clk) disable iff (!checks_on)
        activate_onehot[i] && byp_q[i] |-> (before_q[i] & live & ~byp_q & same_line[i]) == '0);

    // EXCLUSIVE LINE
    a_one_active :
    assert property (@(posedge clk) disable iff (!checks_on)
        request_active[i] |-> (request_active & same_line[i]) == '0);

    // EXACTLY ONCE
    a_rsp_once :
    assert property (@(posedge clk) disable iff (!checks_on)
        rsp_onehot[i] |-> request_active[i] && !byp_q[i] && !answered_q[i]);
    a_free_answered :
    assert property (@(posedge clk) disable iff (!checks_on)
        free_onehot[i] && request_active[i] && !byp_q[i] |-> answered_q[i] || rsp_onehot[i]);
  end

  // STRENGTHENING
  // The invariants that carry the induction of the proofs.
  gen_vec_t offer_onehot;
  gen_vec_t go_onehot;
  gen_vec_t queued_reads;
  logic     age_cycle;
  logic     age_differs;
  logic     reads_wrong;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      offer_onehot[i] = trk_rtr_rsp_valid && (trk_rtr_rsp.entry == TRK_W'(i));
      go_onehot[i] = trk_byp_wr_go_valid && (trk_byp_wr_go.entry == TRK_W'(i));
    end
  end

  always_comb begin
    age_cycle = 1'b0;
    age_differs = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      for (int j = 0; j < GENERAL; j++) begin
        if (older[i][j] && ((older[j] & ~older[i]) != '0)) begin
          age_cycle = 1'b1;
        end
      end
      if (live[i] && (((older[i] ^ before_q[i]) & live) != '0)) begin
        age_differs = 1'b1;
      end
    end
  end

  always_comb begin
    trk_idx_t slot_entry;
    queued_reads = '0;
    reads_wrong = (read_count > 2'd2) || (read_tail != (read_head ^ read_count[0]));
    for (int k = 0; k < 2; k++) begin
      slot_entry = read_slot[read_head^1'(k)].entry;
      if (read_count > 2'(k)) begin
        if (slot_entry >= TRK_W'(GENERAL)) begin
          reads_wrong = 1'b1;
        end else begin
          reads_wrong |= queued_reads[slot_entry] || !request_active[slot_entry]
                      || !mem_busy_q[slot_entry]
                      || (read_slot[read_head^1'(k)].line != entry_line[slot_entry])
                      || (read_slot[read_head^1'(k)].byp != byp_q[slot_entry]);
          queued_reads[slot_entry] = 1'b1;
        end
      end
    end
  end

  // ONE BI PER LINE
  logic bi_line_clash;

  always_comb begin
    bi_line_clash = 1'b0;
    for (int r = 0; r < TRK_BI_RESERVED; r++) begin
      for (int q = r + 1; q < TRK_BI_RESERVED; q++) begin
        if (bi_active[r] && bi_active[q] && (entry_line[GENERAL+q] == entry_line[GENERAL+r])) begin
          bi_line_clash = 1'b1;
        end
      end
    end
  end

  a_bi_one_per_line :
  assert property (@(posedge clk) disable iff (!checks_on) !bi_line_clash);

  // WAKE-UPS
  // A parked entry not yet queued for replay has something that will wake it: the free of an
  // ACTIVE entry or BI of its line, an older entry of its line still to finish, or a free BI entry
  // when it waits for one. A BI that waits to snoop has a holder of its line still to free, and it
  // counts no more holders than are left.
  gen_vec_t unwoken;
  logic [TRK_BI_RESERVED-1:0] bi_unheld;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      logic waker;
      waker = bi_wait_q[i] || (line_free_pending && (line_free == entry_line[i]))
           || (bi_free_pending && (bi_free_line == entry_line[i]));
      for (int j = 0; j < GENERAL; j++) begin
        if ((j != i) && (entry_line[j] == entry_line[i])
            && (request_active[j] || sweep_bi[j] || (pending[j] && older[i][j]))) begin
          waker = 1'b1;
        end
      end
      for (int r = 0; r < TRK_BI_RESERVED; r++) begin
        if (bi_active[r] && (entry_line[GENERAL+r] == entry_line[i])) begin
          waker = 1'b1;
        end
      end
      unwoken[i] = parked_entries[i] && !ready_q[i] && !waker;
    end
    for (int r = 0; r < TRK_BI_RESERVED; r++) begin
      logic holder;
      logic request_holder;
      logic sweep_holder;
      logic free_holder;
      request_holder = 1'b0;
      sweep_holder = 1'b0;
      free_holder = line_free_pending && (line_free == entry_line[GENERAL+r]);
      for (int j = 0; j < GENERAL; j++) begin
        if (entry_line[j] == entry_line[GENERAL+r]) begin
          request_holder |= request_active[j];
          sweep_holder |= sweep_bi[j];
        end
      end
      holder = request_holder || sweep_holder || free_holder;
      bi_unheld[r] = bi_active[r]
                  && ((bi_start_q[r] && !bi_start_candidates[r] && !holder)
                      || (3'(bi_holders[r]) > 3'(request_holder) + 3'(sweep_holder) + 3'(free_holder)));
    end
  end

  a_woken :
  assert property (@(posedge clk) disable iff (!checks_on) unwoken == '0);
  a_bi_wait_pending :
  assert property (@(posedge clk) disable iff (!checks_on) (bi_wait_q & ~pending) == '0);
  a_ready_parked :
  assert property (@(posedge clk) disable iff (!checks_on) (ready_q & ~(parked_entries | replay_onehot)) == '0);
  a_bi_held :
  assert property (@(posedge clk) disable iff (!checks_on) bi_unheld == '0);

  a_age_order :
  assert property (@(posedge clk) disable iff (!checks_on) !age_cycle);
  a_age :
  assert property (@(posedge clk) disable iff (!checks_on) !age_differs);
  a_go_entry :
  assert property (@(posedge clk) disable iff (!checks_on)
      trk_byp_wr_go_valid |-> trk_byp_wr_go.entry < TRK_W'(GENERAL)
                              && (go_onehot & ~(request_active & byp_q & byp_write_q)) == '0);
  a_offer_live :
  assert property (@(posedge clk) disable iff (!checks_on)
      trk_rtr_rsp_valid |-> trk_rtr_rsp.entry < TRK_W'(GENERAL)
                            && (offer_onehot & ~(request_active & ~byp_q & rsp_taken_q & ~answered_q)) == '0);
  a_taken_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
      (request_active & ~byp_q & rsp_taken_q & (mem_busy_q | snp_busy_q | read_wanted_q)) == '0);
  a_taken_answered :
  assert property (@(posedge clk) disable iff (!checks_on)
      (request_active & ~byp_q & rsp_taken_q & ~offer_onehot & ~answered_q) == '0);
  a_answered_taken :
  assert property (@(posedge clk) disable iff (!checks_on) (live & answered_q & ~rsp_taken_q) == '0);
  a_pending_unanswered :
  assert property (@(posedge clk) disable iff (!checks_on) (pending & answered_q) == '0);
  a_free_pending_live :
  assert property (@(posedge clk) disable iff (!checks_on)
      (free_pending & (~(request_active | sweep_bi) | mem_busy_q | read_wanted_q | snp_busy_q)) == '0);
  a_free_pending :
  assert property (@(posedge clk) disable iff (!checks_on)
      (free_pending & request_active & ~byp_q & ~answered_q) == '0);
  a_snoop_busy :
  assert property (@(posedge clk) disable iff (!checks_on)
      (snp_busy_q & ~(request_active & ~byp_q)) == '0
      && (snp_busy_q & ~read_s3_q & (mem_busy_q | read_wanted_q)) == '0);
  a_read_wanted :
  assert property (@(posedge clk) disable iff (!checks_on)
      (read_wanted_q & ~(request_active & ~mem_busy_q)) == '0);
  a_read_queue :
  assert property (@(posedge clk) disable iff (!checks_on) !reads_wrong);

  /* verilator lint_on SYNCASYNCNET */

endmodule
