// Proof environment of one tracker: an abstract pipeline and the units around it, as assumptions.
module rwz_trk_env
  import rwz_pkg::*;
#(
    parameter int unsigned LINE_BITS = 2,    // lines are drawn from 2**LINE_BITS values
    parameter int unsigned DELAY     = 3,    // cycles any unit may take to answer
    parameter bit          CLOSE     = 1'b0, // core 0 is closed and must drain (progress proof)
    parameter int unsigned CLOSE_CORE = 0,
    parameter int unsigned BOUND     = 40    // cycles from the close to an empty tracker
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
      .pipe_trk_update_valid_s4 (update_valid_s4),
      .pipe_trk_update_s4       (update_s4),
      .pipe_trk_search2_valid_s1(1'b0),
      .pipe_trk_search2_s1      ('0),
      .pipe_trk_update2_valid_s4(1'b0),
      .pipe_trk_update2_s4      ('0),
      .trk_pipe_swp_bi_avail_s3 (trk_pipe_swp_bi_avail_s3),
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
      .trk_byp_wr_go_valid      (trk_byp_wr_go_valid),
      .trk_byp_wr_go            (trk_byp_wr_go),
      .trk_rtr_rsp_valid        (trk_rtr_rsp_valid),
      .trk_rtr_rsp              (trk_rtr_rsp),
      .rtr_trk_rsp_ready        (rsp_ready),
      .rtr_trk_core_ready       (core_ready),
      .rtr_trk_done_valid       (rsp_done_valid),
      .rtr_trk_done_entry       (rsp_done_entry),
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
  // Stage A takes one op per cycle, replays ahead of new requests, with a tracker credit for each
  // request, and lines from a small set so that ops collide.
  a_one_op :
  assume property (@(posedge clk) (32'(alloc_take) + 32'(replay_taken) + 32'(release_take)) <= 1);
  a_credit :
  assume property (@(posedge clk) !alloc_take || (trk_pipe_credit && (alloc.entry == trk_pipe_alloc_entry)));
  a_replay_first :
  assume property (@(posedge clk) !trk_pipe_replay_valid || replay_take);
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

  // BOUNDED DELAYS
  logic late;

  always_comb begin
    late = (offer_age_q >= AGE_W'(DELAY)) || (read_offer_age_q >= AGE_W'(DELAY));
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      late |= snoop_age_q[e] >= AGE_W'(DELAY);
    end
    for (int e = 0; e < GENERAL; e++) begin
      late |= (read_age_q[e] >= AGE_W'(DELAY)) || (write_age_q[e] >= AGE_W'(DELAY))
           || (rsp_age_q[e] >= AGE_W'(DELAY));
    end
  end

  // Only the progress proof needs them, so the safety proofs keep the units free.
  a_bounded_delays :
  assume property (@(posedge clk) !CLOSE || !rst_n || !late);
  a_core_ready :
  assume property (@(posedge clk) !CLOSE || (core_ready == '1));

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

  p_quiesce :
  assert property (@(posedge clk) !(CLOSE && (since_q > SINCE_W'(BOUND)) && (closed_entries != '0)));

endmodule
