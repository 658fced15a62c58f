// Proof environment of one tracker: an abstract pipeline and the units around it, as assumptions.
module rwz_trk_env
  import rwz_pkg::*;
#(
    parameter int unsigned LINE_BITS  = 2,     // lines are drawn from 2**LINE_BITS values
    parameter int unsigned DELAY      = 3,     // cycles a unit may take to answer (progress proof)
    parameter bit          CLOSE      = 1'b0,  // CLOSE_CORE closes and must drain (progress proof)
    parameter int unsigned CLOSE_CORE = 0,
    parameter int unsigned BOUND      = 40     // cycles from the close to its last request entry
) (
    input logic clk,

    // STAGE A CHOICES
    input logic        alloc_take,
    input trk_alloc_t  alloc,
    input logic        replay_take,
    input logic        release_take,
    input line_addr_t  release_line,
    input logic        victim_want,
    input trk_update_t outcome,
    input logic        sweep_active,

    // UNITS AROUND THE TRACKER
    input logic         snoop_done_valid,
    input snp_done_t    snoop_done,
    input logic         read_ready,
    input logic         read_done_valid,
    input mem_rd_done_t read_done,
    input logic         write_done_valid,
    input trk_idx_t     write_done_entry,
    input logic         rsp_ready,
    input core_vec_t    core_ready,
    input logic         rsp_done_valid,
    input trk_idx_t     rsp_done_entry,

    // CLOSE
    input logic close_now
);

  localparam int unsigned GENERAL = TRK_GENERAL;
  localparam int unsigned AGE_W = $clog2(DELAY + 2);

  // RESET
  // Only the first cycle is in reset.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // TRACKER
  logic        trk_pipe_credit;
  trk_idx_t    trk_pipe_alloc_entry;
  logic        trk_pipe_replay_valid;
  trk_replay_t trk_pipe_replay;
  logic        trk_pipe_hazard_s3;
  logic        trk_pipe_bi_avail_s3;
  logic        trk_pipe_swp_bi_avail_s3;
  logic        trk_snp_alloc_valid;
  trk_idx_t    trk_snp_alloc_entry;
  logic        trk_snp_start_valid;
  snp_start_t  trk_snp_start;
  logic        [1:0] trk_snp_relseen_valid;
  trk_vec_t    [1:0] trk_snp_relseen_entries;
  core_idx_t   [1:0] trk_snp_relseen_core;
  logic        trk_mem_rd_valid;
  mem_rd_req_t trk_mem_rd;
  logic        trk_byp_wr_go_valid;
  byp_go_t     trk_byp_wr_go;
  logic        trk_rtr_rsp_valid;
  rtr_rsp_req_t trk_rtr_rsp;
  logic        trk_rcfg_range_busy;
  core_vec_t   trk_rcfg_req_cores;
  core_vec_t   trk_rcfg_snp_cores;

  logic        search_valid_s1;
  trk_search_t search_s1;
  logic        update_valid_s4;
  trk_update_t update_s4;

  rwz_trk u_trk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .trk_pipe_credit          (trk_pipe_credit),
      .trk_pipe_alloc_entry     (trk_pipe_alloc_entry),
      .pipe_trk_alloc_valid     (alloc_take),
      .pipe_trk_alloc           (alloc),
      .trk_pipe_replay_valid    (trk_pipe_replay_valid),
      .trk_pipe_replay          (trk_pipe_replay),
      .pipe_trk_replay_ready    (replay_take),
      .pipe_trk_search_valid_s1 (search_valid_s1),
      .pipe_trk_search_s1       (search_s1),
      .trk_pipe_hazard_s3       (trk_pipe_hazard_s3),
      .trk_pipe_bi_avail_s3     (trk_pipe_bi_avail_s3),
      .trk_pipe_llc_pinned_s3   (),
      .pipe_trk_update_valid_s4 (update_valid_s4),
      .pipe_trk_update_s4       (update_s4),
      .pipe_trk_search2_valid_s1(1'b0),
      .pipe_trk_search2_s1      ('0),
      .pipe_trk_update2_valid_s4(1'b0),
      .pipe_trk_update2_s4      ('0),
      .trk_pipe_swp_bi_avail_s3 (trk_pipe_swp_bi_avail_s3),
      .trk_pipe_llc_pinned2_s3  (),
      .trk_snp_alloc_valid      (trk_snp_alloc_valid),
      .trk_snp_alloc_entry      (trk_snp_alloc_entry),
      .trk_snp_start_valid      (trk_snp_start_valid),
      .trk_snp_start            (trk_snp_start),
      .trk_snp_relseen_valid    (trk_snp_relseen_valid),
      .trk_snp_relseen_entries  (trk_snp_relseen_entries),
      .trk_snp_relseen_core     (trk_snp_relseen_core),
      .snp_trk_done_valid       (snoop_done_valid),
      .snp_trk_done             (snoop_done),
      .trk_mem_rd_valid         (trk_mem_rd_valid),
      .trk_mem_rd               (trk_mem_rd),
      .mem_trk_rd_ready         (read_ready),
      .mem_trk_rd_done_valid    (read_done_valid),
      .mem_trk_rd_done          (read_done),
      .mem_trk_byp_wr_done_valid(write_done_valid),
      .mem_trk_byp_wr_done_entry(write_done_entry),
      .mem_trk_wb_kept_valid    ('0),
      .mem_trk_wb_kept          ('0),
      .trk_llc_join_valid       (),
      .trk_llc_join             (),
      .llc_trk_rd_done_valid    ('0),
      .llc_trk_rd_done          ('0),
      .llc_trk_wr_done_valid    ('0),
      .llc_trk_wr_done          ('0),
      .llc_trk_ldb_valid        (1'b0),
      .llc_trk_ldb_entry        ('0),
      .llc_trk_ldb_err          (1'b0),
      .trk_byp_wr_go_valid      (trk_byp_wr_go_valid),
      .trk_byp_wr_go            (trk_byp_wr_go),
      .trk_rtr_rsp_valid        (trk_rtr_rsp_valid),
      .trk_rtr_rsp              (trk_rtr_rsp),
      .rtr_trk_rsp_ready        (rsp_ready),
      .rtr_trk_core_ready       (core_ready),
      .rtr_trk_done_valid       (rsp_done_valid),
      .rtr_trk_done_entry       (rsp_done_entry),
      .swp_trk_sweep_active     (sweep_active),
      .trk_swp_bi_free          (),
      .rcfg_trk_range           ('0),
      .trk_rcfg_range_busy      (trk_rcfg_range_busy),
      .trk_rcfg_req_cores       (trk_rcfg_req_cores),
      .trk_rcfg_snp_cores       (trk_rcfg_snp_cores)
  );

  // ABSTRACT PIPELINE
  // An op moves from stage A to S4 in four cycles, one op per cycle. S3 samples the hazard and the
  // BI entry offer, and S4 parks the op on a hazard or on a wanted victim with no BI entry.
  typedef struct packed {
    logic       valid;
    logic       fresh;  // a new admission, not a replay
    op_kind_e   kind;
    trk_idx_t   entry;
    line_addr_t line;
    logic       byp_write;
    logic       victim;
    logic       hazard;
    logic       bi_avail;
  } stage_t;

  logic   replay_taken;
  stage_t op_a;
  stage_t op_s1;
  stage_t op_s2;
  stage_t op_s3;
  stage_t op_s4;

  assign replay_taken = trk_pipe_replay_valid && replay_take;

  always_comb begin
    op_a = '0;
    op_a.valid = alloc_take || replay_taken || release_take;
    op_a.victim = victim_want;
    if (alloc_take) begin
      op_a.fresh = 1'b1;
      op_a.kind = alloc.byp ? OP_BYP : OP_REQ;
      op_a.entry = alloc.entry;
      op_a.line = alloc.line;
      op_a.byp_write = alloc.byp && alloc.byp_write;
    end else if (replay_taken) begin
      op_a.kind = trk_pipe_replay.byp ? OP_BYP : OP_REQ;
      op_a.entry = trk_pipe_replay.entry;
      op_a.line = trk_pipe_replay.line;
      op_a.byp_write = trk_pipe_replay.byp && trk_pipe_replay.byp_write;
    end else begin
      op_a.kind = OP_REL;
      op_a.line = release_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s1.valid <= 1'b0;
      op_s2.valid <= 1'b0;
      op_s3.valid <= 1'b0;
      op_s4.valid <= 1'b0;
    end else begin
      op_s1 <= op_a;
      op_s2 <= op_s1;
      op_s3 <= op_s2;
      op_s4 <= op_s3;
      op_s4.hazard <= trk_pipe_hazard_s3;
      op_s4.bi_avail <= trk_pipe_bi_avail_s3;
    end
  end

  assign search_valid_s1 = op_s1.valid;
  assign search_s1 = '{kind: op_s1.kind, entry: op_s1.entry, line: op_s1.line};

  logic lookup_s4;
  logic park_s4;
  logic bi_park_s4;

  assign lookup_s4 = op_s4.valid && (op_s4.kind != OP_REL);
  assign bi_park_s4 = (op_s4.kind == OP_REQ) && op_s4.victim && !op_s4.bi_avail && !op_s4.hazard;
  assign park_s4 = op_s4.hazard || bi_park_s4;

  always_comb begin
    update_s4 = outcome;
    update_s4.kind = op_s4.kind;
    update_s4.entry = op_s4.entry;
    update_s4.line = op_s4.line;
    update_s4.park = lookup_s4 && park_s4;
    update_s4.park_for_bi = lookup_s4 && bi_park_s4;
    update_s4.bi_valid = lookup_s4 && !park_s4 && (op_s4.kind == OP_REQ) && op_s4.victim;
    update_s4.bi_sweep = 1'b0;
    update_s4.bi_line = line_addr_t'(outcome.bi_line[LINE_BITS-1:0]);
    // the proofs cover the tracker without the slice, so no lookup hits or pins a way
    update_s4.llc = '0;
    if (op_s4.kind == OP_BYP) begin
      update_s4.snp_targets = '0;
      update_s4.need_data = 1'b0;
      update_s4.mem_read_s3 = outcome.mem_read_s3 && !op_s4.byp_write;
    end else begin
      update_s4.mem_read_s3 = outcome.mem_read_s3 && outcome.need_data;
    end
  end

  assign update_valid_s4 = op_s4.valid;

  // STAGE A RULES
  // Stage A takes one op per cycle, a tracker credit with each request, and lines from a small set so
  // that ops collide. A replay offer blocks new requests. It can wait for a stalled stage A in the
  // safety proofs, while the progress proof takes it at once.
  a_one_op :
  assume property (@(posedge clk) (32'(alloc_take) + 32'(replay_taken) + 32'(release_take)) <= 1);
  a_credit :
  assume property (@(posedge clk) !alloc_take || (trk_pipe_credit && (alloc.entry == trk_pipe_alloc_entry)));
  a_replay_first :
  assume property (@(posedge clk) !trk_pipe_replay_valid || replay_take || (!CLOSE && !alloc_take));
  a_alloc_line :
  assume property (@(posedge clk) (alloc.line >> LINE_BITS) == '0);
  a_release_line :
  assume property (@(posedge clk) (release_line >> LINE_BITS) == '0);
  a_no_input_in_reset :
  assume property (@(posedge clk) rst_n || !(alloc_take || release_take));

  // UNITS AROUND THE TRACKER
  // Each unit answers only what it was given, once, and within DELAY cycles.
  trk_vec_t snoop_out_q;
  logic [GENERAL-1:0] read_out_q;
  logic [GENERAL-1:0] write_out_q;
  logic [GENERAL-1:0] rsp_out_q;
  logic [AGE_W-1:0] snoop_age_q[TRK_ENTRIES];
  logic [AGE_W-1:0] read_age_q[GENERAL];
  logic [AGE_W-1:0] write_age_q[GENERAL];
  logic [AGE_W-1:0] rsp_age_q[GENERAL];
  logic [AGE_W-1:0] offer_age_q;
  logic [AGE_W-1:0] read_offer_age_q;

  logic read_issue;
  logic read_s3_issue;

  assign read_issue = trk_mem_rd_valid && read_ready;
  assign read_s3_issue = update_valid_s4 && update_s4.mem_read_s3 && lookup_s4 && !park_s4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_out_q <= '0;
      read_out_q <= '0;
      write_out_q <= '0;
      rsp_out_q <= '0;
      offer_age_q <= '0;
      read_offer_age_q <= '0;
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        snoop_age_q[e] <= '0;
      end
      for (int e = 0; e < GENERAL; e++) begin
        read_age_q[e] <= '0;
        write_age_q[e] <= '0;
        rsp_age_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        if (snoop_done_valid && (snoop_done.entry == TRK_W'(e))) begin
          snoop_out_q[e] <= 1'b0;
        end else if (trk_snp_start_valid && (trk_snp_start.entry == TRK_W'(e))) begin
          snoop_out_q[e] <= 1'b1;
        end
        snoop_age_q[e] <= snoop_out_q[e] ? snoop_age_q[e] + 1'b1 : '0;
      end
      for (int e = 0; e < GENERAL; e++) begin
        if (read_done_valid && (read_done.entry == TRK_W'(e))) begin
          read_out_q[e] <= 1'b0;
        end else if ((read_issue && (trk_mem_rd.entry == TRK_W'(e)))
                     || (read_s3_issue && (update_s4.entry == TRK_W'(e)))) begin
          read_out_q[e] <= 1'b1;
        end
        if (write_done_valid && (write_done_entry == TRK_W'(e))) begin
          write_out_q[e] <= 1'b0;
        end else if (trk_byp_wr_go_valid && (trk_byp_wr_go.entry == TRK_W'(e))) begin
          write_out_q[e] <= 1'b1;
        end
        if (rsp_done_valid && (rsp_done_entry == TRK_W'(e))) begin
          rsp_out_q[e] <= 1'b0;
        end else if (trk_rtr_rsp_valid && rsp_ready && (trk_rtr_rsp.entry == TRK_W'(e))) begin
          rsp_out_q[e] <= 1'b1;
        end
        read_age_q[e] <= read_out_q[e] ? read_age_q[e] + 1'b1 : '0;
        write_age_q[e] <= write_out_q[e] ? write_age_q[e] + 1'b1 : '0;
        rsp_age_q[e] <= rsp_out_q[e] ? rsp_age_q[e] + 1'b1 : '0;
      end
      offer_age_q <= (trk_rtr_rsp_valid && !rsp_ready) ? offer_age_q + 1'b1 : '0;
      read_offer_age_q <= (trk_mem_rd_valid && !read_ready) ? read_offer_age_q + 1'b1 : '0;
    end
  end

  a_snoop_done :
  assume property (@(posedge clk) !snoop_done_valid || snoop_out_q[snoop_done.entry]);
  a_read_done :
  assume property (@(posedge clk) !read_done_valid
      || ((read_done.entry < TRK_W'(GENERAL)) && read_out_q[read_done.entry]));
  a_write_done :
  assume property (@(posedge clk) !write_done_valid
      || ((write_done_entry < TRK_W'(GENERAL)) && write_out_q[write_done_entry]));
  a_rsp_done :
  assume property (@(posedge clk) !rsp_done_valid
      || ((rsp_done_entry < TRK_W'(GENERAL)) && rsp_out_q[rsp_done_entry]));

  // HARNESS INVARIANTS
  // The bookkeeping above agrees with the tracker's entries in every reachable state. These are
  // asserted for the induction step, and hold by construction of the harness.
  logic [GENERAL-1:0] offered_entry;

  always_comb begin
    for (int e = 0; e < GENERAL; e++) begin
      offered_entry[e] = trk_rtr_rsp_valid && (trk_rtr_rsp.entry == TRK_W'(e));
    end
  end

  p_rsp_out_entry :
  assert property (@(posedge clk) !rst_n
      || ((rsp_out_q & ~(u_trk.request_active & ~u_trk.byp_q & u_trk.rsp_taken_q & ~offered_entry
                         & ~u_trk.u_free.done_q)) == '0));
  p_write_out_entry :
  assert property (@(posedge clk) !rst_n
      || (((write_out_q & ~(u_trk.request_active & u_trk.byp_q & u_trk.byp_write_q
                            & ~u_trk.u_free.done_q)) == '0)
          && ((u_trk.byp_q & u_trk.byp_write_q & (u_trk.mem_busy_q | u_trk.read_wanted_q)) == '0)));

  // The slice is tied off, so its state in the tracker stays empty. A BI whose snoop ended in the
  // cycle of another BI's free waits a cycle for its own, with no snoop out.
  p_slice_idle :
  assert property (@(posedge clk) !rst_n
      || ((u_trk.u_llc.later_q == '0) && (u_trk.u_llc.pend_q == '0) && (u_trk.u_llc.kept_q == '0)
          && (u_trk.finished_q == '0) && (u_trk.merge_q == '0) && (u_trk.u_pins.pin_q == '0)
          && ((u_trk.u_bi.ended_q & ~(u_trk.u_bi.active_q & ~u_trk.u_bi.start_q)) == '0)
          && ((u_trk.u_bi.ended_q & snoop_out_q[TRK_ENTRIES-1:GENERAL]) == '0)));

  logic [GENERAL-1:0] queued_reads;

  always_comb begin
    queued_reads = '0;
    for (int k = 0; k < 2; k++) begin
      if (u_trk.u_offer.read_count_q > 2'(k)) begin
        queued_reads |= GENERAL'(1) << u_trk.u_offer.read_slot_q[u_trk.u_offer.read_head_q ^ 1'(k)].entry;
      end
    end
  end

  p_read_out_entry :
  assert property (@(posedge clk) !rst_n
      || (((read_out_q & ~(u_trk.request_active & ~u_trk.u_free.done_q)) == '0)
          && ((read_out_q & queued_reads) == '0) && (u_trk.mem_busy_q == (read_out_q | queued_reads))));
  p_snoop_out_entry :
  assert property (@(posedge clk) !rst_n
      || ((snoop_out_q[GENERAL-1:0] & ~(u_trk.request_active & u_trk.snp_busy_q)) == '0)
      && ((snoop_out_q[TRK_ENTRIES-1:GENERAL] & ~(u_trk.u_bi.active_q & ~u_trk.u_bi.start_q)) == '0));
  p_no_sweep_bi :
  assert property (@(posedge clk) !rst_n
      || ((u_trk.sweep_bi_entries == '0) && (u_trk.u_sweep_bi.empty_q == '0)));

  // Each lookup in flight belongs to its own entry, which waits for it, and the CAM's search
  // registers follow the ops.
  stage_t ops[4];
  logic   pipe_wrong;
  logic   search_wrong;

  assign ops[0] = op_s1;
  assign ops[1] = op_s2;
  assign ops[2] = op_s3;
  assign ops[3] = op_s4;

  always_comb begin
    pipe_wrong = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (ops[s].valid && ((ops[s].line >> LINE_BITS) != '0)) begin
        pipe_wrong = 1'b1;
      end
      if (ops[s].valid && (ops[s].kind != OP_REL)) begin
        if ((ops[s].kind == OP_SWP) || (ops[s].entry >= TRK_W'(GENERAL))) begin
          pipe_wrong = 1'b1;
        end else if ((s == 0) && ops[s].fresh) begin
          pipe_wrong |= !u_trk.admit_valid_q || (u_trk.admit_q.entry != ops[s].entry)
                     || (u_trk.admit_q.line != ops[s].line)
                     || (u_trk.admit_q.byp != (ops[s].kind == OP_BYP))
                     || ((u_trk.admit_q.byp && u_trk.admit_q.byp_write) != ops[s].byp_write)
                     || !u_trk.free_entries[ops[s].entry];
        end else begin
          pipe_wrong |= !u_trk.waiting_entries[ops[s].entry]
                     || (u_trk.entry_line[ops[s].entry] != ops[s].line)
                     || (u_trk.byp_q[ops[s].entry] != (ops[s].kind == OP_BYP))
                     || (ops[s].byp_write != (u_trk.byp_q[ops[s].entry] && u_trk.byp_write_q[ops[s].entry]));
        end
        for (int t = s + 1; t < 4; t++) begin
          if (ops[t].valid && (ops[t].kind != OP_REL) && (ops[t].entry == ops[s].entry)) begin
            pipe_wrong = 1'b1;
          end
        end
      end
    end
    for (int e = 0; e < GENERAL; e++) begin
      if ((u_trk.waiting_entries[e] || u_trk.parked_entries[e] || u_trk.request_active[e])
          && ((u_trk.entry_line[e] >> LINE_BITS) != '0)) begin
        pipe_wrong = 1'b1;
      end
    end
    for (int r = 0; r < TRK_BI_RESERVED; r++) begin
      if (u_trk.bi_active[r] && ((u_trk.entry_line[GENERAL+r] >> LINE_BITS) != '0)) begin
        pipe_wrong = 1'b1;
      end
    end
    if (u_trk.admit_valid_q != (op_s1.valid && op_s1.fresh && (op_s1.kind != OP_REL))) begin
      pipe_wrong = 1'b1;
    end
    // a BI entry offered in S3 is still free in S4, since only the op in S4 takes one
    if (op_s4.valid && op_s4.bi_avail && (u_trk.bi_free_clean == '0)) begin
      pipe_wrong = 1'b1;
    end
    if (op_s1.valid && !op_s1.fresh && (op_s1.kind != OP_REL)) begin
      pipe_wrong |= u_trk.replay_onehot != (GENERAL'(1) << op_s1.entry);
    end else begin
      pipe_wrong |= u_trk.replay_onehot != '0;
    end
  end

  always_comb begin
    search_wrong = (u_trk.u_cam.u_search.valid_s2_q != op_s2.valid)
                || (u_trk.u_cam.u_search.valid_s3_q != op_s3.valid);
    if (op_s2.valid) begin
      search_wrong |= (u_trk.u_cam.u_search.kind_s2_q != op_s2.kind)
                   || (u_trk.u_cam.u_search.entry_s2_q != op_s2.entry)
                   || (u_trk.u_cam.u_search.line_s2_q != op_s2.line);
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        search_wrong |= u_trk.u_cam.u_search.match_s2_q[e] != (u_trk.entry_line[e] == op_s2.line);
      end
    end
    if (op_s3.valid) begin
      search_wrong |= (u_trk.u_cam.u_search.kind_s3_q != op_s3.kind)
                   || (u_trk.u_cam.u_search.line_s3_q != op_s3.line);
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        search_wrong |= u_trk.u_cam.u_search.match_s3_q[e] != (u_trk.entry_line[e] == op_s3.line);
      end
      if (op_s3.kind != OP_REL) begin
        search_wrong |= u_trk.u_cam.u_search.older_s3_q != u_trk.older[op_s3.entry];
      end
    end
    if (op_s4.valid) begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        search_wrong |= u_trk.u_cam.u_search.match_s4_q[e] != (u_trk.entry_line[e] == op_s4.line);
      end
    end
  end

  // REPLAY OFFER
  // The registered offer names one parked entry queued for replay and carries that entry's fields.
  logic offer_wrong;

  always_comb begin
    offer_wrong = (u_trk.u_replay.offer_valid_q != (u_trk.u_replay.offer != '0))
               || ((u_trk.u_replay.offer & (u_trk.u_replay.offer - 1'b1)) != '0)
               || ((u_trk.u_replay.offer & ~(u_trk.parked_entries & u_trk.ready_q)) != '0);
    for (int e = 0; e < GENERAL; e++) begin
      if (u_trk.u_replay.offer[e]) begin
        offer_wrong |= (trk_pipe_replay.entry != TRK_W'(e))
                    || (trk_pipe_replay.line != u_trk.entry_line[e])
                    || (trk_pipe_replay.core != u_trk.core_q[e])
                    || (trk_pipe_replay.opcode != u_trk.opcode_q[e])
                    || (trk_pipe_replay.id != u_trk.id_q[e])
                    || (trk_pipe_replay.byp != u_trk.byp_q[e])
                    || (trk_pipe_replay.byp_write != u_trk.byp_write_q[e])
                    || (trk_pipe_replay.piece != u_trk.piece_q[e]);
      end
    end
  end

  p_replay_offer :
  assert property (@(posedge clk) !rst_n || !offer_wrong);

  // CREDIT
  // The registered counts match the entries open in this cycle, and the kept flag the KEPT state.
  logic credit_wrong;

  always_comb begin
    credit_wrong = (u_trk.kept_any_q != (u_trk.kept_entries != '0))
                || (u_trk.credit_one_q != (u_trk.open_entries != '0))
                || (u_trk.credit_two_q != ((u_trk.open_entries & (u_trk.open_entries - 1'b1)) != '0));
  end

  p_credit_counts :
  assert property (@(posedge clk) !rst_n || !credit_wrong);

  p_pipe_entries :
  assert property (@(posedge clk) !rst_n || !pipe_wrong);
  p_search_follows :
  assert property (@(posedge clk) !rst_n || !search_wrong);

  // BOUNDED DELAYS
  // An answer comes at most DELAY cycles after its request, and an offer waits at most DELAY - 1
  // cycles. The age of an answered request is stale for a cycle, so only outstanding ones count.
  logic late;

  always_comb begin
    late = (offer_age_q >= AGE_W'(DELAY)) || (read_offer_age_q >= AGE_W'(DELAY));
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      late |= snoop_out_q[e] && (snoop_age_q[e] >= AGE_W'(DELAY));
    end
    for (int e = 0; e < GENERAL; e++) begin
      late |= (read_out_q[e] && (read_age_q[e] >= AGE_W'(DELAY)))
           || (write_out_q[e] && (write_age_q[e] >= AGE_W'(DELAY)))
           || (rsp_out_q[e] && (rsp_age_q[e] >= AGE_W'(DELAY)));
    end
  end

  // Only the progress proof needs them, so the safety proofs keep the units free.
  a_bounded_delays :
  assume property (@(posedge clk) !CLOSE || !rst_n || !late);
  a_core_ready :
  assume property (@(posedge clk) !CLOSE || (core_ready == '1));

  // FILTER CONTENTS
  // A victim is a line the filter holds, from a request's lookup of it until its BI is born.
  // Without this the harness could evict a parked entry's line again and again, which the
  // filter cannot do, so the progress proof assumes it.
  localparam int unsigned LINES = 2 ** LINE_BITS;

  logic [LINES-1:0] held_lines_q;
  logic [LINE_BITS-1:0] victim_line;
  logic [LINE_BITS-1:0] lookup_line;

  assign victim_line = outcome.bi_line[LINE_BITS-1:0];
  assign lookup_line = op_s4.line[LINE_BITS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_lines_q <= '0;
    end else begin
      if (update_s4.bi_valid) begin
        held_lines_q[victim_line] <= 1'b0;
      end
      if (lookup_s4 && !park_s4 && (op_s4.kind == OP_REQ)) begin
        held_lines_q[lookup_line] <= 1'b1;
      end
    end
  end

  a_victim_held :
  assume property (@(posedge clk) !CLOSE || !update_s4.bi_valid
      || (held_lines_q[victim_line] && (victim_line != lookup_line)));

  // CLOSE
  // Once a core closes, stage A admits nothing more of it.
  logic closed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (close_now) begin
      closed_q <= 1'b1;
    end
  end

  a_closed :
  assume property (@(posedge clk) !(CLOSE && (closed_q || close_now) && alloc_take && !alloc.byp
      && (alloc.core == core_idx_t'(CLOSE_CORE))));
  a_close_off :
  assume property (@(posedge clk) CLOSE || !close_now);

  // QUIESCE PROGRESS
  localparam int unsigned SINCE_W = $clog2(BOUND + 2);

  logic [SINCE_W-1:0] since_q;
  logic [GENERAL-1:0] closed_entries;

  always_ff @(posedge clk) begin
    if (!rst_n || !closed_q) begin
      since_q <= '0;
    end else if (since_q <= SINCE_W'(BOUND)) begin
      since_q <= since_q + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      closed_entries[i] = (u_trk.waiting_entries[i] || u_trk.parked_entries[i]
                           || u_trk.request_active[i]) && !u_trk.byp_q[i]
                       && (u_trk.core_q[i] == core_idx_t'(CLOSE_CORE));
    end
  end

  // PROGRESS INVARIANTS
  // Every entry that waits has something that will end the wait. These hold in every reachable
  // state and keep the induction of the quiesce property away from stuck states.
  localparam int unsigned RESERVED = TRK_BI_RESERVED;

  logic [GENERAL-1:0]  in_flight;
  logic [GENERAL-1:0]  unwoken;
  logic [GENERAL-1:0]  request_stuck;
  logic [RESERVED-1:0] bi_stuck;
  logic [GENERAL-1:0]  go_entry;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < 4; s++) begin
      if (ops[s].valid && (ops[s].kind != OP_REL) && !((s == 0) && ops[s].fresh)) begin
        in_flight |= GENERAL'(1) << ops[s].entry;
      end
    end
    for (int e = 0; e < GENERAL; e++) begin
      go_entry[e] = u_trk.trk_byp_wr_go_valid && (u_trk.trk_byp_wr_go.entry == TRK_W'(e));
    end
  end

  // A parked entry is woken by the free of an ACTIVE entry or BI of its line, after an older
  // entry of its line, or by a free BI entry when it waits for one.
  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      logic waker;
      waker = u_trk.bi_wait_q[i]
           || (u_trk.u_cam.free_pending_q && (u_trk.u_cam.free_line_q == u_trk.entry_line[i]))
           || (u_trk.u_cam.bi_free_pending_q && (u_trk.u_cam.bi_free_line_q == u_trk.entry_line[i]));
      for (int j = 0; j < GENERAL; j++) begin
        if ((j != i) && (u_trk.entry_line[j] == u_trk.entry_line[i])
            && (u_trk.request_active[j]
                || ((u_trk.waiting_entries[j] || u_trk.parked_entries[j]) && u_trk.older[i][j]))) begin
          waker = 1'b1;
        end
      end
      for (int r = 0; r < RESERVED; r++) begin
        if (u_trk.bi_active[r] && (u_trk.entry_line[GENERAL+r] == u_trk.entry_line[i])) begin
          waker = 1'b1;
        end
      end
      unwoken[i] = u_trk.parked_entries[i] && !u_trk.ready_q[i] && !waker;
    end
  end

  // An ACTIVE entry always has a part in flight, or everything in for its response.
  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      logic done;
      done = u_trk.u_free.done_q[i];
      request_stuck[i] = u_trk.request_active[i] && (
          (!u_trk.byp_q[i] && !u_trk.rsp_taken_q[i] && u_trk.need_data_q[i] && !u_trk.data_ok_q[i]
           && !u_trk.snp_busy_q[i] && !u_trk.mem_busy_q[i] && !u_trk.read_wanted_q[i])
          || (!u_trk.byp_q[i] && u_trk.rsp_taken_q[i] && !offered_entry[i] && !rsp_out_q[i] && !done)
          || (u_trk.snp_busy_q[i] && !snoop_out_q[i])
          || (u_trk.byp_q[i] && u_trk.byp_write_q[i] && !go_entry[i] && !write_out_q[i] && !done)
          || (u_trk.byp_q[i] && !u_trk.byp_write_q[i] && !u_trk.mem_busy_q[i] && !u_trk.read_wanted_q[i]
              && !done));
    end
  end

  // A BI waits for the ACTIVE request of its line, for its snoop, or for its free once its snoop has
  // ended. The harness has no sweep BI, so a BI counts at most one holder, and only while that
  // holder is still to free.
  always_comb begin
    for (int r = 0; r < RESERVED; r++) begin
      logic holder;
      holder = u_trk.u_cam.free_pending_q && (u_trk.u_cam.free_line_q == u_trk.entry_line[GENERAL+r]);
      for (int j = 0; j < GENERAL; j++) begin
        if (u_trk.request_active[j] && (u_trk.entry_line[j] == u_trk.entry_line[GENERAL+r])) begin
          holder = 1'b1;
        end
      end
      bi_stuck[r] = u_trk.u_bi.active_q[r]
                 && ((u_trk.u_bi.start_q[r] && !u_trk.u_bi.start_candidates[r] && !holder)
                     || (!u_trk.u_bi.start_q[r] && !snoop_out_q[GENERAL+r] && !u_trk.u_bi.ended_q[r])
                     || (u_trk.u_bi.holders_q[r] > (holder ? 2'd1 : 2'd0)));
    end
  end

  // ONE BI PER LINE
  // A victim leaves the filter at its BI's birth and returns only with a lookup of its line, which
  // waits for the BI, so two reserved BIs never hold one line.
  logic bi_line_clash;

  always_comb begin
    bi_line_clash = 1'b0;
    for (int r = 0; r < RESERVED; r++) begin
      if (u_trk.bi_active[r]) begin
        if (held_lines_q[u_trk.entry_line[GENERAL+r][LINE_BITS-1:0]]) begin
          bi_line_clash = 1'b1;
        end
        for (int q = r + 1; q < RESERVED; q++) begin
          if (u_trk.bi_active[q] && (u_trk.entry_line[GENERAL+q] == u_trk.entry_line[GENERAL+r])) begin
            bi_line_clash = 1'b1;
          end
        end
      end
    end
  end

  p_bi_one_per_line :
  assert property (@(posedge clk) !CLOSE || !rst_n || !bi_line_clash);

  p_in_flight :
  assert property (@(posedge clk) !CLOSE || !rst_n || (u_trk.waiting_entries == in_flight));
  p_bi_wait_pending :
  assert property (@(posedge clk) !CLOSE || !rst_n
      || ((u_trk.bi_wait_q & ~(u_trk.waiting_entries | u_trk.parked_entries)) == '0));
  p_replay_ready :
  assert property (@(posedge clk) !CLOSE || !rst_n
      || ((u_trk.ready_q & ~(u_trk.parked_entries | u_trk.replay_onehot)) == '0));
  p_woken :
  assert property (@(posedge clk) !CLOSE || !rst_n || (unwoken == '0));
  p_request_moves :
  assert property (@(posedge clk) !CLOSE || !rst_n || (request_stuck == '0));
  p_bi_moves :
  assert property (@(posedge clk) !CLOSE || !rst_n || (bi_stuck == '0));
  p_since_closed :
  assert property (@(posedge clk) !CLOSE || !rst_n || closed_q || (since_q == '0));

  c_drain_late :
  cover property (@(posedge clk) CLOSE && (since_q == SINCE_W'(BOUND)) && (closed_entries != '0));

  p_quiesce :
  assert property (@(posedge clk) !(CLOSE && (since_q > SINCE_W'(BOUND)) && (closed_entries != '0)));

endmodule
