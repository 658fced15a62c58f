// Tracker status for the reconfiguration engine.
module rwz_trk_status
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE WRITES
    input logic             alloc_valid,
    input trk_idx_t         alloc_entry,
    input line_addr_t       alloc_line,
    input logic       [1:0] birth_valid,
    input trk_idx_t   [1:0] birth_entry,
    input line_addr_t [1:0] birth_line,
    input line_addr_t       entry_line   [TRK_ENTRIES],
    input trk_vec_t         write_entries,               // lines written this cycle

    // ENTRIES
    input trk_vec_t                    live,                   // every entry not free
    input logic      [TRK_GENERAL-1:0] request,                // core requests in any state
    input core_idx_t                   core    [TRK_GENERAL],
    input core_vec_t                   snooped [TRK_ENTRIES],  // unanswered snoop targets
    input logic                        sweep_bi,               // a sweep BI is live

    // RECONFIGURATION
    input  page_range_t [1:0] rcfg_trk_range,
    output logic              trk_rcfg_range_busy,
    output core_vec_t         trk_rcfg_req_cores,
    output core_vec_t         trk_rcfg_snp_cores
);

  localparam int unsigned WRITES = 3;
  localparam int unsigned PAGE_LINE_LSB = PAGE_LSB - LINE_OFFSET_W;

  typedef struct packed {
    trk_idx_t entry;
    page_t    page;
  } line_write_t;

  page_range_t [1:0] range_q;
  logic [WRITES-1:0] write_valid_q;
  line_write_t [WRITES-1:0] write_q;
  trk_vec_t in_range_q;
  logic scan_q;
  trk_idx_t cursor_q;
  logic range_changed;
  logic range_valid;
  logic [WRITES-1:0] write_hit;
  logic busy_q;
  core_vec_t req_cores_q;
  core_vec_t snp_cores_q;

  // page offset not compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic page_t page_of(input line_addr_t line);
    return line[LINE_ADDR_W-1:PAGE_LINE_LSB];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_ranges(input page_t page, input page_range_t [1:0] ranges);
    logic hit;
    hit = 1'b0;
    for (int r = 0; r < 2; r++) begin
      hit |= ranges[r].valid && (page >= ranges[r].base) && (page <= ranges[r].limit);
    end
    return hit;
  endfunction

  // RANGE COPY AND RESCAN
  // Each entry's in-range bit is computed once, when its line is written. A change of range
  // restarts a walk that recomputes every entry, one per cycle, and busy is held up until the
  // walk ends, so a stale bit is never trusted.
  assign range_changed = rcfg_trk_range != range_q;
  assign range_valid = rcfg_trk_range[0].valid || rcfg_trk_range[1].valid
                    || range_q[0].valid || range_q[1].valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_q  <= '0;
      scan_q   <= 1'b0;
      cursor_q <= '0;
    end else begin
      range_q <= rcfg_trk_range;
      if (range_changed) begin
        scan_q   <= 1'b1;
        cursor_q <= '0;
      end else if (scan_q) begin
        scan_q   <= cursor_q != TRK_W'(TRK_ENTRIES - 1);
        cursor_q <= cursor_q + 1'b1;
      end
    end
  end

  // WRITE COMPARES, a cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= {birth_valid, alloc_valid};
    end
  end

  // the admission is loaded every cycle, so its late valid drives a single flop
  always_ff @(posedge clk) begin
    write_q[0].entry <= alloc_entry;
    write_q[0].page  <= page_of(alloc_line);
    for (int b = 0; b < 2; b++) begin
      if (birth_valid[b]) begin
        write_q[b+1].entry <= birth_entry[b];
        write_q[b+1].page  <= page_of(birth_line[b]);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      write_hit[w] = write_valid_q[w] && in_ranges(write_q[w].page, range_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_range_q <= '0;
    end else begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (scan_q && (cursor_q == TRK_W'(i))) begin
          in_range_q[i] <= in_ranges(page_of(entry_line[i]), range_q);
        end
        for (int w = 0; w < WRITES; w++) begin
          if (write_valid_q[w] && (write_q[w].entry == TRK_W'(i))) begin
            in_range_q[i] <= write_hit[w];
          end
        end
        // the last user's bit must not count while the new line is compared
        if (write_entries[i]) begin
          in_range_q[i] <= 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      req_cores_q <= '0;
      snp_cores_q <= '0;
    end else begin
      core_vec_t req_cores;
      core_vec_t snp_cores;
      req_cores = '0;
      snp_cores = '0;
      // A free entry's core is never reset, so it is masked before it selects a bit.
      for (int i = 0; i < TRK_GENERAL; i++) begin
        if (request[i]) begin
          req_cores[core[i]] = 1'b1;
        end
      end
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        snp_cores |= snooped[i];
      end
      // An entry written last cycle counts through its compare before its bit is stored. Sweep BIs
      // count whatever their page, so that a MAINT completes only once they are answered.
      busy_q <= ((live & in_range_q) != '0) || (write_hit != '0)
             || ((scan_q || range_changed) && range_valid) || sweep_bi;
      req_cores_q <= req_cores;
      snp_cores_q <= snp_cores;
    end
  end

  assign trk_rcfg_range_busy = busy_q;
  assign trk_rcfg_req_cores  = req_cores_q;
  assign trk_rcfg_snp_cores  = snp_cores_q;

endmodule
