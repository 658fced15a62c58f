// Read queue and AR channel of one bank.
module rwz_mem_rd_queue
  import rwz_pkg::*;
#(
    parameter int unsigned DEP_PORTS = 3  // writes joining in one cycle
) (
    input logic clk,
    input logic rst_n,
    input logic live,   // live after first edge

    // READ REQUESTS
    input  logic        pipe_mem_rd_valid_s3,
    input  mem_rd_req_t pipe_mem_rd_s3,
    input  logic        trk_mem_rd_valid,
    input  mem_rd_req_t trk_mem_rd,
    output logic        mem_trk_rd_ready,

    // WRITE ORDERING
    output line_addr_t s3_check_line,
    input  logic       s3_check_hit,
    input  wb_slot_t   s3_check_slot,
    output line_addr_t trk_check_line,
    input  logic       trk_check_hit,
    input  wb_slot_t   trk_check_slot,
    input  logic       wb_free_valid,
    input  wb_slot_t   wb_free_slot,

    // COMPLETION
    input  logic       rd_done_valid,
    input  trk_idx_t   rd_done_entry,
    output line_addr_t rd_done_line,

    // READS AHEAD OF A NEW WRITE
    input  line_addr_t [DEP_PORTS-1:0] wb_dep_line,     // line of each new write
    output logic       [DEP_PORTS-1:0] wb_dep_rd_hit,   // earlier read still busy
    output trk_idx_t   [DEP_PORTS-1:0] wb_dep_rd_entry,

    // ARRIVAL TO THE LINE-DATA BUFFER
    output logic        rd_arrive_valid,
    output mem_rd_req_t rd_arrive,

    // AXI4 READ ADDRESS
    output logic [   MEM_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready
);

  // QUEUE STATE
  // A read is busy from arrival to its last R beat, queued until AR, and blocked while it waits for a B.
  trk_vec_t    queued_q;
  trk_vec_t    dep_valid_q;
  trk_vec_t    busy_q;

  // ARRIVAL AND ISSUE
  logic        arrive_valid;
  logic        s3_direct;
  logic        trk_direct;
  logic        direct;
  trk_vec_t    eligible;
  trk_idx_t    pick_idx;
  logic        pick_any;
  logic        ar_free;
  logic        ar_load;

  // ARRIVAL STAGE
  logic        arr_valid_q;
  logic        arr_s3_q;  // the arrival came from S3
  logic        arr_direct_q;  // went straight to AR
  mem_rd_req_t arr_s3_req_q;
  logic        arr_s3_hit_q;
  wb_slot_t    arr_s3_slot_q;
  mem_rd_req_t arr_trk_req_q;
  logic        arr_trk_hit_q;
  wb_slot_t    arr_trk_slot_q;
  mem_rd_req_t arrived;
  logic        arrived_hit;
  wb_slot_t    arrived_slot;
  logic        arrived_dep;
  logic        arrived_ready;  // stage read free to issue, AR permitting
  logic        arrived_issue;
  logic        enqueue;

  // AR REGISTERS
  logic        ar_valid_q;
  logic        ar_s3_q;  // S3 register selected
  trk_idx_t    ar_s3_entry_q;
  line_addr_t  ar_s3_line_q;
  trk_idx_t    ar_entry_q;
  line_addr_t  ar_line_q;

  // PER-ENTRY FIELDS
  wb_slot_t    dep_slot_q                                                [TRK_ENTRIES];
  line_addr_t  line_q                                                    [TRK_ENTRIES];

  // ARRIVAL
  // The S3 read cannot wait, so a tracker read is held off in a cycle where S3 delivers one.
  assign mem_trk_rd_ready = live && !pipe_mem_rd_valid_s3;
  assign arrive_valid = pipe_mem_rd_valid_s3 || trk_mem_rd_valid;
  assign s3_check_line = pipe_mem_rd_s3.line;
  assign trk_check_line = trk_mem_rd.line;

  // ISSUE
  // A read with no queued read ready ahead of it and no earlier write to its line goes straight to AR.
  // The late S3 valid only reaches the AR valid, the AR source select and the arrival stage flags.
  assign eligible = queued_q & ~dep_valid_q;
  assign ar_free = !ar_valid_q || m_axi_arready;
  assign s3_direct = !s3_check_hit && !pick_any && !arrived_issue && ar_free;
  assign trk_direct = trk_mem_rd_valid && !trk_check_hit && !pick_any && !arrived_issue && ar_free;
  assign direct = pipe_mem_rd_valid_s3 ? s3_direct : trk_direct;
  assign ar_load = ar_free && (pick_any || arrived_issue || direct);

  // grant index only
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_rr_arb #(
      .N(TRK_ENTRIES)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (ar_free),
      .grant      (),
      .grant_idx  (pick_idx),
      .grant_valid(pick_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ARRIVAL STAGE
  // Reads are written into the per-entry state a cycle after they arrive, so the 64-entry decode stays
  // off the S3 path. The write-order check was made in the arrival cycle. A B of the awaited slot in the
  // stage cycle is applied here. A stage read that is ready leaves for AR ahead of new arrivals.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_q  <= 1'b0;
      arr_s3_q     <= 1'b0;
      arr_direct_q <= 1'b0;
    end else begin
      arr_valid_q  <= arrive_valid;
      arr_s3_q     <= pipe_mem_rd_valid_s3;
      arr_direct_q <= direct;
    end
  end

  // The S3 copy is taken in every cycle, so no enable waits for the S3 valid.
  always_ff @(posedge clk) begin
    arr_s3_req_q  <= pipe_mem_rd_s3;
    arr_s3_hit_q  <= s3_check_hit;
    arr_s3_slot_q <= s3_check_slot;
    if (trk_mem_rd_valid) begin
      arr_trk_req_q  <= trk_mem_rd;
      arr_trk_hit_q  <= trk_check_hit;
      arr_trk_slot_q <= trk_check_slot;
    end
  end

  assign arrived = arr_s3_q ? arr_s3_req_q : arr_trk_req_q;
  assign arrived_hit = arr_s3_q ? arr_s3_hit_q : arr_trk_hit_q;
  assign arrived_slot = arr_s3_q ? arr_s3_slot_q : arr_trk_slot_q;
  assign arrived_dep = arrived_hit && !(wb_free_valid && (wb_free_slot == arrived_slot));
  assign arrived_ready = arr_valid_q && !arr_direct_q && !arrived_hit;
  assign arrived_issue = arrived_ready && !pick_any && ar_free;
  assign enqueue = arr_valid_q && !arr_direct_q && !arrived_issue;

  // QUEUE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      dep_valid_q <= '0;
      busy_q <= '0;
    end else begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (wb_free_valid && (dep_slot_q[i] == wb_free_slot)) begin
          dep_valid_q[i] <= 1'b0;
        end
      end
      if (ar_free && pick_any) begin
        queued_q[pick_idx] <= 1'b0;
      end
      if (rd_done_valid) begin
        busy_q[rd_done_entry] <= 1'b0;
      end
      if (arr_valid_q) begin
        busy_q[arrived.entry] <= 1'b1;
      end
      if (enqueue) begin
        queued_q[arrived.entry] <= 1'b1;
        dep_valid_q[arrived.entry] <= arrived_dep;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arr_valid_q) begin
      line_q[arrived.entry] <= arrived.line;
    end
    if (enqueue) begin
      dep_slot_q[arrived.entry] <= arrived_slot;
    end
  end

  assign rd_done_line = line_q[rd_done_entry];

  // WRITE AFTER READ
  // The write joined in the previous cycle, so every read that arrived up to that cycle is older and
  // sits in busy_q or in the arrival stage now. A read completing in this cycle is left out, because its
  // completion would not be seen by the new write.
  trk_vec_t busy_open;

  always_comb begin
    busy_open = busy_q;
    if (rd_done_valid) begin
      busy_open[rd_done_entry] = 1'b0;
    end
  end

  for (genvar port = 0; port < DEP_PORTS; port++) begin : g_dep
    trk_vec_t dep_match;
    logic     arrived_match;

    always_comb begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        dep_match[i] = busy_open[i] && (line_q[i] == wb_dep_line[port]);
      end
    end

    assign arrived_match = arr_valid_q && (arrived.line == wb_dep_line[port]);

    // At most one busy read holds a line, because the tracker orders same-line reads.
    always_comb begin
      wb_dep_rd_entry[port] = arrived_match ? arrived.entry : '0;
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (dep_match[i]) begin
          wb_dep_rd_entry[port] |= trk_idx_t'(i);
        end
      end
    end

    assign wb_dep_rd_hit[port] = (dep_match != '0) || arrived_match;
  end
  assign rd_arrive_valid = arr_valid_q;
  assign rd_arrive = arrived;

  // AR REGISTERS
  // A direct S3 read loads a register of its own. Queued, stage and tracker reads share the other one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_s3_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
      ar_s3_q <= pipe_mem_rd_valid_s3 && !pick_any && !arrived_issue;
    end
  end

  // Each register loads in every cycle that it does not hold a stalled AR. A register loaded in a
  // cycle that chose the other one is never seen, because ar_s3_q points away from it until its next
  // load. The two enables split the AR ready's fan-out, and the source select leaves the ready out.
  logic ar_s3_open;
  logic ar_shared_open;

  assign ar_s3_open = !(ar_valid_q && ar_s3_q) || m_axi_arready;
  assign ar_shared_open = !(ar_valid_q && !ar_s3_q) || m_axi_arready;

  always_ff @(posedge clk) begin
    if (ar_s3_open) begin
      ar_s3_entry_q <= pipe_mem_rd_s3.entry;
      ar_s3_line_q  <= pipe_mem_rd_s3.line;
    end
    if (ar_shared_open) begin
      if (pick_any) begin
        ar_entry_q <= pick_idx;
        ar_line_q  <= line_q[pick_idx];
      end else if (arrived_ready) begin
        ar_entry_q <= arrived.entry;
        ar_line_q  <= arrived.line;
      end else begin
        ar_entry_q <= trk_mem_rd.entry;
        ar_line_q  <= trk_mem_rd.line;
      end
    end
  end

  assign m_axi_arid = MEM_ID_W'(ar_s3_q ? ar_s3_entry_q : ar_entry_q);
  assign m_axi_araddr = {ar_s3_q ? ar_s3_line_q : ar_line_q, LINE_OFFSET_W'(0)};
  assign m_axi_arlen = AXI_LEN_W'(BEATS_PER_LINE - 1);
  assign m_axi_arsize = AXI_SIZE_W'($clog2(AXI_STRB_W));
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arvalid = ar_valid_q;

endmodule
