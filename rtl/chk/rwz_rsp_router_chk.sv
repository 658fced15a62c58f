// Assertions on the response router.
module rwz_rsp_router_chk
  import rwz_pkg::*;
(
    // the checker takes every port of the router and watches only some of their bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    // disable iff samples the reset that the router's flops use asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic         [NUM_BANKS-1:0] trk_rtr_rsp_valid,
    input rtr_rsp_req_t [NUM_BANKS-1:0] trk_rtr_rsp,
    input logic         [NUM_BANKS-1:0] rtr_trk_rsp_ready,
    input core_vec_t    [NUM_BANKS-1:0] rtr_trk_core_ready,
    input logic         [NUM_BANKS-1:0] rtr_trk_done_valid,
    input trk_idx_t     [NUM_BANKS-1:0] rtr_trk_done_entry,

    input logic       [NUM_BANKS-1:0] rtr_mem_ldb_rd_valid,
    input trk_idx_t   [NUM_BANKS-1:0] rtr_mem_ldb_rd_entry,
    input line_data_t [NUM_BANKS-1:0] mem_rtr_ldb_rdata,

    input logic         [NUM_BANKS-1:0][1:0] pipe_rtr_relcomp_valid,
    input rtr_relcomp_t [NUM_BANKS-1:0][1:0] pipe_rtr_relcomp,

    input core_vec_t ing_rtr_rel_accept,
    input core_vec_t rtr_ing_relcomp_space,
    input core_vec_t rtr_ing_rel_over,

    input logic      [NUM_BANKS-1:0][NUM_CORES-1:0] snp_rtr_snp_valid,
    input core_snp_t [NUM_BANKS-1:0][NUM_CORES-1:0] snp_rtr_snp,
    input logic      [NUM_BANKS-1:0][NUM_CORES-1:0] rtr_snp_snp_ready,

    input logic      [NUM_CORES-1:0] node_core_rsp_valid,
    input logic      [NUM_CORES-1:0] core_node_rsp_ready,
    input core_rsp_t [NUM_CORES-1:0] node_core_rsp,
    input logic      [NUM_CORES-1:0] node_core_snp_valid,
    input logic      [NUM_CORES-1:0] core_node_snp_ready,
    input core_snp_t [NUM_CORES-1:0] node_core_snp,

    // internal
    input core_vec_t            done_pending,
    input logic [NUM_BANKS-1:0] capture_valid_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ARMING AFTER A RANDOM START
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
  wire checks_on = rst_n && reset_seen;

  localparam int unsigned OWED_SLOTS = 4 * CORE_MAX_RELS;
  localparam int unsigned OWED_AGE_W = 8;

  // ROUTER STATUS
  // idle and overflow flags
  core_vec_t                 port_idle;
  core_vec_t [NUM_BANKS-1:0] relcomp_lost;
  logic                      rtr_idle;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_port_status
    assign port_idle[c] = !rwz_rsp_router.g_core[c].u_port.buffer_valid_q &&
        !rwz_rsp_router.g_core[c].u_port.done_pending_q &&
        (rwz_rsp_router.g_core[c].u_port.relcomp_pending == '0);

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
      assign relcomp_lost[b][c] = 32'(rwz_rsp_router.g_core[c].u_port.g_relcomp[b].u_queue.count_q) +
          32'(rwz_rsp_router.g_core[c].u_port.g_relcomp[b].u_queue.push_count) > CORE_MAX_RELS;
    end
  end

  assign rtr_idle = (port_idle == '1) && (capture_valid_q == '0);

  // SHADOW STATE
  // Per core: the tracker response in flight and whether a data response is between its beats.
  // Per bank and entry: the last beat went out and the done report is owed.
  logic      [NUM_CORES-1:0]             in_flight_q;
  logic      [NUM_CORES-1:0][BANK_W-1:0] in_flight_bank_q;
  trk_idx_t  [NUM_CORES-1:0]             in_flight_entry_q;
  logic      [NUM_CORES-1:0]             middle_q;
  core_rsp_t [NUM_CORES-1:0]             first_beat_q;
  trk_vec_t  [NUM_BANKS-1:0]             done_owed_q;

  core_vec_t                             last_beat;  // tracker response sent

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_shadow
    logic                  accepted;
    logic     [BANK_W-1:0] accepted_bank;
    trk_idx_t              accepted_entry;

    always_comb begin
      accepted       = 1'b0;
      accepted_bank  = '0;
      accepted_entry = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (trk_rtr_rsp_valid[b] && rtr_trk_rsp_ready[b] && (trk_rtr_rsp[b].core == CORE_W'(c)))
        begin
          accepted       = 1'b1;
          accepted_bank  = BANK_W'(b);
          accepted_entry = trk_rtr_rsp[b].entry;
        end
      end
    end

    assign last_beat[c] = node_core_rsp_valid[c] && core_node_rsp_ready[c] &&
        node_core_rsp[c].last && (node_core_rsp[c].opcode != RSP_REL_COMP);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight_q[c]       <= 1'b0;
        in_flight_bank_q[c]  <= '0;
        in_flight_entry_q[c] <= '0;
        middle_q[c]          <= 1'b0;
        first_beat_q[c]      <= '0;
      end else begin
        if (accepted) begin
          in_flight_q[c]       <= 1'b1;
          in_flight_bank_q[c]  <= accepted_bank;
          in_flight_entry_q[c] <= accepted_entry;
        end else if (last_beat[c]) begin
          in_flight_q[c] <= 1'b0;
        end
        if (node_core_rsp_valid[c] && core_node_rsp_ready[c]) begin
          middle_q[c]     <= !node_core_rsp[c].last;
          first_beat_q[c] <= node_core_rsp[c];
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_shadow
    for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_entry
      logic finished;

      always_comb begin
        finished = 1'b0;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (last_beat[c] && (in_flight_bank_q[c] == BANK_W'(b)) &&
              (in_flight_entry_q[c] == TRK_W'(e))) begin
            finished = 1'b1;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          done_owed_q[b][e] <= 1'b0;
        end else if (finished) begin
          done_owed_q[b][e] <= 1'b1;
        end else if (rtr_trk_done_valid[b] && (rtr_trk_done_entry[b] == TRK_W'(e))) begin
          done_owed_q[b][e] <= 1'b0;
        end
      end
    end
  end

  // CORE PORTS
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    rsp_valid_held :
    assert property (@(posedge clk) disable iff (!checks_on)
        node_core_rsp_valid[c] && !core_node_rsp_ready[c] |=>
        node_core_rsp_valid[c] && $stable(
        node_core_rsp[c]
    ));

    snp_valid_held :
    assert property (@(posedge clk) disable iff (!checks_on)
        node_core_snp_valid[c] && !core_node_snp_ready[c] |=>
        node_core_snp_valid[c] && $stable(
        node_core_snp[c]
    ));

    // beat 1 follows beat 0
    rsp_beats_contiguous :
    assert property (@(posedge clk) disable iff (!checks_on)
        node_core_rsp_valid[c] && middle_q[c] |->
        node_core_rsp[c].last && (node_core_rsp[c].opcode == first_beat_q[c].opcode) &&
        (node_core_rsp[c].id == first_beat_q[c].id));

    rsp_beat_count :
    assert property (@(posedge clk) disable iff (!checks_on)
        node_core_rsp_valid[c] && !middle_q[c] |->
        node_core_rsp[c].last == ((node_core_rsp[c].opcode == RSP_COMP_E) ||
                                  (node_core_rsp[c].opcode == RSP_REL_COMP)));

    // one tracker response per core
    rsp_last_owned :
    assert property (@(posedge clk) disable iff (!checks_on)
        node_core_rsp_valid[c] && core_node_rsp_ready[c] && node_core_rsp[c].last &&
        (node_core_rsp[c].opcode != RSP_REL_COMP) |-> in_flight_q[c]);

    // a response ends only after the done report of the one before was taken
    done_report_kept :
    assert property (@(posedge clk) disable iff (!checks_on) last_beat[c] |-> !done_pending[c]);

    // SNP port driven by its bank
    snp_ready_one_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        !(rtr_snp_snp_ready[0][c] && rtr_snp_snp_ready[1][c]));

    snp_from_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        node_core_snp_valid[c] && core_node_snp_ready[c] |->
        (rtr_snp_snp_ready[0][c] && snp_rtr_snp_valid[0][c] && (node_core_snp[c] == snp_rtr_snp[0][c])) ||
        (rtr_snp_snp_ready[1][c] && snp_rtr_snp_valid[1][c] && (node_core_snp[c] == snp_rtr_snp[1][c])));

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      relcomp_no_overflow :
      assert property (@(posedge clk) disable iff (!checks_on) !relcomp_lost[b][c]);
    end

    // ingress starts a release only while the router shows RelComp space for the core
    rel_accept_with_space :
    assert property (@(posedge clk) disable iff (!checks_on)
        ing_rtr_rel_accept[c] |-> rtr_ing_relcomp_space[c]);

    // Each RelComp lets at most two tracker responses end on the port between its push and its own
    // delivery. Owed RelComps sit in slots with the responses they have seen. A delivery frees the
    // oldest slot of its id; ids repeat only for a core beyond the release limit, where the oldest
    // is the best guess.
    logic [OWED_SLOTS-1:0] owed_valid_q;
    rel_id_t [OWED_SLOTS-1:0] owed_id_q;
    logic [OWED_SLOTS-1:0][1:0] owed_passed_q;
    logic [OWED_SLOTS-1:0][OWED_AGE_W-1:0] owed_age_q;
    logic [OWED_SLOTS-1:0] owed_valid_d;
    rel_id_t [OWED_SLOTS-1:0] owed_id_d;
    logic [OWED_SLOTS-1:0][1:0] owed_passed_d;
    logic [OWED_SLOTS-1:0][OWED_AGE_W-1:0] owed_age_d;
    logic relcomp_sent;
    rel_id_t sent_id;
    logic slots_overflow;

    assign relcomp_sent = node_core_rsp_valid[c] && core_node_rsp_ready[c] &&
        (node_core_rsp[c].opcode == RSP_REL_COMP);
    assign sent_id = rel_id_t'(node_core_rsp[c].id);

    always_comb begin
      int unsigned oldest;
      logic found;
      logic placed;
      oldest = 0;
      found = 1'b0;
      placed = 1'b0;
      owed_valid_d = owed_valid_q;
      owed_id_d = owed_id_q;
      owed_passed_d = owed_passed_q;
      owed_age_d = owed_age_q;
      slots_overflow = 1'b0;
      // age and responses seen
      for (int i = 0; i < OWED_SLOTS; i++) begin
        if (owed_valid_q[i]) begin
          if (owed_age_q[i] != '1) begin
            owed_age_d[i] = owed_age_q[i] + 1'b1;
          end
          if (last_beat[c] && (owed_passed_q[i] != 2'd3)) begin
            owed_passed_d[i] = owed_passed_q[i] + 1'b1;
          end
        end
      end
      // delivery
      if (relcomp_sent) begin
        for (int i = 0; i < OWED_SLOTS; i++) begin
          if (owed_valid_q[i] && (owed_id_q[i] == sent_id) &&
              (!found || (owed_age_q[i] > owed_age_q[oldest]))) begin
            oldest = i;
            found  = 1'b1;
          end
        end
        if (found) begin
          owed_valid_d[oldest] = 1'b0;
        end
      end
      // pushes
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (pipe_rtr_relcomp_valid[b][lane] && (pipe_rtr_relcomp[b][lane].core == CORE_W'(c))) begin
            placed = 1'b0;
            for (int i = 0; i < OWED_SLOTS; i++) begin
              if (!placed && !owed_valid_d[i]) begin
                owed_valid_d[i] = 1'b1;
                owed_id_d[i] = pipe_rtr_relcomp[b][lane].id;
                owed_passed_d[i] = '0;
                owed_age_d[i] = '0;
                placed = 1'b1;
              end
            end
            slots_overflow |= !placed;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_valid_q <= '0;
        owed_id_q <= '0;
        owed_passed_q <= '0;
        owed_age_q <= '0;
      end else begin
        owed_valid_q <= owed_valid_d;
        owed_id_q <= owed_id_d;
        owed_passed_q <= owed_passed_d;
        owed_age_q <= owed_age_d;
      end
    end

    relcomp_delivery_owed :
    assert property (@(posedge clk) disable iff (!checks_on) relcomp_sent |-> (owed_valid_q != '0));

    relcomp_slots_enough :
    assert property (@(posedge clk) disable iff (!checks_on) !slots_overflow);

    for (genvar i = 0; i < OWED_SLOTS; i++) begin : g_owed
      relcomp_not_held :
      assert property (@(posedge clk) disable iff (!checks_on)
          owed_valid_q[i] |-> owed_passed_q[i] <= 2'd2);
    end
  end

  // BANK HANDSHAKES
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    accept_into_empty_buffer :
    assert property (@(posedge clk) disable iff (!checks_on)
        trk_rtr_rsp_valid[b] && rtr_trk_rsp_ready[b] |-> !in_flight_q[trk_rtr_rsp[b].core]);

    done_after_last_beat :
    assert property (@(posedge clk) disable iff (!checks_on)
        rtr_trk_done_valid[b] |-> done_owed_q[b][rtr_trk_done_entry[b]]);
  end

  // buffer shown to one bank
  core_ready_exclusive :
  assert property (@(posedge clk) disable iff (!checks_on)
      (rtr_trk_core_ready[0] & rtr_trk_core_ready[1]) == '0);

  banks_never_collide :
  assert property (@(posedge clk) disable iff (!checks_on)
      trk_rtr_rsp_valid[0] && rtr_trk_rsp_ready[0] && trk_rtr_rsp_valid[1] && rtr_trk_rsp_ready[1] |->
      trk_rtr_rsp[0].core != trk_rtr_rsp[1].core);

  idle_means_empty :
  assert property (@(posedge clk) disable iff (!checks_on)
      rtr_idle |-> (node_core_rsp_valid == '0) && (done_owed_q == '0));

endmodule
