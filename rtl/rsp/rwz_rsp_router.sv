// Response router of the home node.
module rwz_rsp_router
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RESPONSES FROM THE TRACKERS
    input  logic         [NUM_BANKS-1:0] trk_rtr_rsp_valid,
    input  rtr_rsp_req_t [NUM_BANKS-1:0] trk_rtr_rsp,
    output logic         [NUM_BANKS-1:0] rtr_trk_rsp_ready,
    output core_vec_t    [NUM_BANKS-1:0] rtr_trk_core_ready,
    output logic         [NUM_BANKS-1:0] rtr_trk_done_valid,
    output trk_idx_t     [NUM_BANKS-1:0] rtr_trk_done_entry,

    // LINE-DATA BUFFER READS
    output logic       [NUM_BANKS-1:0] rtr_mem_ldb_rd_valid,
    output trk_idx_t   [NUM_BANKS-1:0] rtr_mem_ldb_rd_entry,
    input  line_data_t [NUM_BANKS-1:0] mem_rtr_ldb_rdata,

    // RELCOMP FROM BOTH LANES OF THE PIPELINES, always taken
    input logic         [NUM_BANKS-1:0][1:0] pipe_rtr_relcomp_valid,
    input rtr_relcomp_t [NUM_BANKS-1:0][1:0] pipe_rtr_relcomp,

    // RELEASE SPACE
    input  core_vec_t ing_rtr_rel_accept,
    output core_vec_t rtr_ing_relcomp_space,
    output core_vec_t rtr_ing_rel_over,

    // SNP OFFERS FROM THE SNOOP ENGINES
    input  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] snp_rtr_snp_valid,
    input  core_snp_t [NUM_BANKS-1:0][NUM_CORES-1:0] snp_rtr_snp,
    output logic      [NUM_BANKS-1:0][NUM_CORES-1:0] rtr_snp_snp_ready,

    // CORE PORTS
    output logic      [NUM_CORES-1:0] node_core_rsp_valid,
    input  logic      [NUM_CORES-1:0] core_node_rsp_ready,
    output core_rsp_t [NUM_CORES-1:0] node_core_rsp,
    output logic      [NUM_CORES-1:0] node_core_snp_valid,
    input  logic      [NUM_CORES-1:0] core_node_snp_ready,
    output core_snp_t [NUM_CORES-1:0] node_core_snp
);

  // PER-CORE STATE SEEN BY THE BANKS
  core_vec_t port_trk_ready;
  core_vec_t done_pending;
  logic [NUM_CORES-1:0][BANK_W-1:0] done_bank;
  trk_idx_t [NUM_CORES-1:0] done_entry;
  core_vec_t [NUM_BANKS-1:0] done_taken;
  core_vec_t bank_turn_q;  // bank shown the buffer

  // ACCEPT
  // A free buffer is shown to one bank at a time, its turn holder, so the two banks never pick one core
  // in the same cycle. A tracker picks its offer from these readies a cycle ahead, so the buffer is hidden
  // from the other bank while an offer for it is shown, and every offer is taken once the buffer is free.
  // While the buffer is free and no offer names it, the turn passes every cycle, so an unloaded bank
  // waits at most one cycle. An accept passes the turn to the other bank, which keeps it until the buffer
  // is free again, so neither bank can starve the other on one core.
  logic running_q;
  core_vec_t turn_open;  // holder may load buffer
  core_vec_t [NUM_BANKS-1:0] offered;  // core named by the bank's offer
  logic [NUM_BANKS-1:0] bank_accept;
  logic [NUM_BANKS-1:0] bank_need_data;
  core_vec_t core_load;
  logic [NUM_CORES-1:0][BANK_W-1:0] accept_bank;
  logic [NUM_BANKS-1:0] capture_valid_q;
  core_idx_t [NUM_BANKS-1:0] capture_core_q;

  assign turn_open = running_q ? port_trk_ready : '0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_ready
    for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
      assign offered[b][c] = trk_rtr_rsp_valid[b] && (trk_rtr_rsp[b].core == CORE_W'(c));
      assign rtr_trk_core_ready[b][c] = turn_open[c] && (bank_turn_q[c] == 1'(b)) &&
          !offered[1-b][c];
    end

    assign bank_accept[b] = trk_rtr_rsp_valid[b] && turn_open[trk_rtr_rsp[b].core];
    assign bank_need_data[b] = (trk_rtr_rsp[b].opcode == RSP_DATA_E) ||
        (trk_rtr_rsp[b].opcode == RSP_DATA_S);
  end

  assign rtr_trk_rsp_ready = bank_accept;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_turn
    assign core_load[c] = (bank_accept[0] && (trk_rtr_rsp[0].core == CORE_W'(c))) ||
        (bank_accept[1] && (trk_rtr_rsp[1].core == CORE_W'(c)));
    assign accept_bank[c] = (bank_accept[1] && (trk_rtr_rsp[1].core == CORE_W'(c))) ? 1'b1 : 1'b0;
  end

  // no buffer is offered to a tracker while the router is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_turn_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_load[c]) begin
          bank_turn_q[c] <= !accept_bank[c];
        end else if (turn_open[c] && !offered[0][c] && !offered[1][c]) begin
          bank_turn_q[c] <= !bank_turn_q[c];
        end
      end
    end
  end

  // LINE-DATA READS
  // The whole line is read at the accept, so a bank can take a response every cycle.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_read
    assign rtr_mem_ldb_rd_valid[b] = bank_accept[b] && bank_need_data[b];
    assign rtr_mem_ldb_rd_entry[b] = trk_rtr_rsp[b].entry;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture_valid_q[b] <= 1'b0;
      end else begin
        capture_valid_q[b] <= rtr_mem_ldb_rd_valid[b];
      end
    end

    always_ff @(posedge clk) begin
      if (rtr_mem_ldb_rd_valid[b]) begin
        capture_core_q[b] <= trk_rtr_rsp[b].core;
      end
    end
  end

  // CORE PORTS
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic                            load;
    logic       [   BANK_W-1:0]      load_bank;
    logic       [NUM_BANKS-1:0]      capture_hit;
    logic                            line_write;
    line_data_t                      line_write_data;
    logic       [NUM_BANKS-1:0][1:0] relcomp_push;
    rel_id_t    [NUM_BANKS-1:0][1:0] relcomp_push_id;
    logic       [NUM_BANKS-1:0]      taken;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign capture_hit[b] = capture_valid_q[b] && (capture_core_q[b] == CORE_W'(c));
      for (genvar lane = 0; lane < 2; lane++) begin : g_lane
        assign relcomp_push[b][lane] = pipe_rtr_relcomp_valid[b][lane] &&
            (pipe_rtr_relcomp[b][lane].core == CORE_W'(c));
        assign relcomp_push_id[b][lane] = pipe_rtr_relcomp[b][lane].id;
      end
      assign taken[b] = done_taken[b][c];
    end

    assign load = core_load[c];
    assign load_bank = accept_bank[c];

    // only the bank that filled this buffer returns data for it
    assign line_write = capture_hit != '0;
    assign line_write_data = capture_hit[1] ? mem_rtr_ldb_rdata[1] : mem_rtr_ldb_rdata[0];

    rwz_rsp_core_port u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .trk_ready       (port_trk_ready[c]),
        .trk_load        (load),
        .trk_load_bank   (load_bank),
        .trk_load_entry  (trk_rtr_rsp[load_bank].entry),
        .trk_load_opcode (trk_rtr_rsp[load_bank].opcode),
        .trk_load_id     (trk_rtr_rsp[load_bank].id),
        .trk_load_err    (trk_rtr_rsp[load_bank].err),
        .line_write      (line_write),
        .line_write_data (line_write_data),
        .relcomp_push    (relcomp_push),
        .relcomp_push_id (relcomp_push_id),
        .rel_accept      (ing_rtr_rel_accept[c]),
        .relcomp_space   (rtr_ing_relcomp_space[c]),
        .rel_over        (rtr_ing_rel_over[c]),
        .done_pending    (done_pending[c]),
        .done_bank       (done_bank[c]),
        .done_entry      (done_entry[c]),
        .done_taken      (taken != '0),
        .rsp_valid       (node_core_rsp_valid[c]),
        .rsp             (node_core_rsp[c]),
        .rsp_ready       (core_node_rsp_ready[c])
    );
  end

  // DONE REPORTS
  // Several cores can finish responses of one bank in a cycle, so each core keeps its report
  // until its bank's round robin takes it.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_done
    core_vec_t done_request;
    core_idx_t done_core;
    logic      done_any;

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_request
      assign done_request[c] = done_pending[c] && (done_bank[c] == BANK_W'(b));
    end

    rwz_rr_arb #(
        .N(NUM_CORES)
    ) u_done_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (done_request),
        .advance    (done_any),
        .grant      (done_taken[b]),
        .grant_idx  (done_core),
        .grant_valid(done_any)
    );

    assign rtr_trk_done_valid[b] = done_any;
    assign rtr_trk_done_entry[b] = done_entry[done_core];
  end

  // SNP MERGE
  // Once a bank's offer is shown and not taken, the core stays with that bank until the transfer,
  // so the port keeps a stable snoop.
  logic [NUM_CORES-1:0] snp_lock_q;
  logic [NUM_CORES-1:0] snp_lock_bank_q;
  logic [NUM_CORES-1:0] snp_prefer_q;
  logic [NUM_CORES-1:0] snp_sel;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (snp_lock_q[c]) begin
        snp_sel[c] = snp_lock_bank_q[c];
      end else if (snp_rtr_snp_valid[0][c] && snp_rtr_snp_valid[1][c]) begin
        snp_sel[c] = snp_prefer_q[c];
      end else begin
        snp_sel[c] = snp_rtr_snp_valid[1][c];
      end
      node_core_snp_valid[c] = snp_rtr_snp_valid[snp_sel[c]][c];
      node_core_snp[c] = snp_rtr_snp[snp_sel[c]][c];
      rtr_snp_snp_ready[0][c] = core_node_snp_ready[c] && !snp_sel[c];
      rtr_snp_snp_ready[1][c] = core_node_snp_ready[c] && snp_sel[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_lock_q      <= '0;
      snp_lock_bank_q <= '0;
      snp_prefer_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (node_core_snp_valid[c] && core_node_snp_ready[c]) begin
          snp_lock_q[c]   <= 1'b0;
          snp_prefer_q[c] <= !snp_sel[c];
        end else if (node_core_snp_valid[c]) begin
          snp_lock_q[c]      <= 1'b1;
          snp_lock_bank_q[c] <= snp_sel[c];
        end
      end
    end
  end

endmodule
