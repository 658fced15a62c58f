// Free pick of the general tracker entries and the entry kept for the next sweep BI.
module rwz_trk_free
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMPLETIONS
    input logic [TRK_GENERAL-1:0] free_events,  // entries that complete this cycle
    output logic [TRK_GENERAL-1:0] free_onehot,  // the entry freed this cycle
    output logic free_valid,  // an entry frees this cycle

    // ENTRIES
    input logic [TRK_GENERAL-1:0] free_entries,
    input logic [TRK_GENERAL-1:0] alloc_onehot,  // being admitted
    input logic [TRK_GENERAL-1:0] kept_entries,
    input logic kept_any,  // an entry is KEPT, from a flop
    input logic [TRK_GENERAL-1:0] sweep_bi_entries,

    // SWEEP BIS
    input logic sweep_active,  // the walker runs a sweep
    input logic sweep_birth,  // kept entry becomes sweep BI
    input logic clean_port_idle,  // snoop alloc port free
    input logic sweep_pass_s1,  // a sweep pass in S1
    output logic kept_want,  // entry wanted for sweep
    output logic [TRK_GENERAL-1:0] kept_pick,  // becomes the kept entry
    output logic kept_release,  // kept entry back to credits
    output logic kept_clean,  // kept entry cleared in engine
    output trk_idx_t kept_entry,
    output logic kept_ready,  // kept and cleared
    output logic swp_bi_avail_s3,
    output logic swp_bi_free  // room for a pass taken now, from a flop
);

  localparam int unsigned GENERAL = TRK_GENERAL;
  localparam int unsigned SWEEP_COUNT_W = $clog2(TRK_SWEEP_BI_MAX + 1);

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t done_q;  // complete, awaiting free pick
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(GENERAL)-1:0] free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [SWEEP_COUNT_W-1:0] sweep_count_q;
  logic [SWEEP_COUNT_W-1:0] sweep_count_d;
  logic sweep_free;
  logic kept_clean_q;
  logic pass_s2_q;
  logic pass_s3_q;
  logic bi_free_q;

  // Bit i of the suffix is the OR of bits i and up, built as a tree of log depth.
  function automatic gen_vec_t highest(input gen_vec_t bits);
    gen_vec_t suffix;
    suffix = bits;
    for (int shift = 1; shift < GENERAL; shift = shift * 2) begin
      suffix = suffix | (suffix >> shift);
    end
    return bits & ~(suffix >> 1);
  endfunction

  // FREE PICK
  // Requests, pieces and sweep BIs can complete in the same cycle, yet the CAM compares one freed
  // general line per cycle. Completions are registered first and one entry is freed per cycle,
  // which also keeps the completion ports off the path into the CAM.
  rwz_rr_arb #(
      .N(GENERAL)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_q),
      .advance    (1'b1),
      .grant      (free_onehot),
      .grant_idx  (free_index),
      .grant_valid(free_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= (done_q & ~free_onehot) | free_events;
    end
  end

  // SWEEP BI COUNT
  assign sweep_free = (free_onehot & sweep_bi_entries) != '0;
  assign sweep_count_d = sweep_count_q + SWEEP_COUNT_W'(sweep_birth) - SWEEP_COUNT_W'(sweep_free);

  // HIGHEST OPEN ENTRY
  // The two highest free entries come from registered state alone. The admission can only take one
  // of them away, so it selects between the two rather than feeding a priority chain.
  gen_vec_t free_top;
  gen_vec_t free_next;
  gen_vec_t open_top;

  assign free_top = highest(free_entries);
  assign free_next = highest(free_entries & ~free_top);
  assign open_top = ((alloc_onehot & free_top) != '0) ? free_next : free_top;

  // KEPT ENTRY
  // From the start of a sweep, one general entry is kept out of the credits for its next BI. It is
  // taken from the free entries, and while one is wanted the credit is withheld from the last free
  // entry, so the next entry to free goes to the sweep ahead of new requests. The walker lowers its
  // active flag only once every pass, revisits included, has left S4, so no sweep BI is born after
  // the kept entry returns. The pick looks at registered state only, which keeps it off the path of
  // the free pick.
  assign kept_want = sweep_active && !(kept_any && !sweep_birth)
                  && ((sweep_count_q + SWEEP_COUNT_W'(sweep_birth)) < SWEEP_COUNT_W'(TRK_SWEEP_BI_MAX));
  assign kept_pick = kept_want ? open_top : '0;
  assign kept_release = kept_any && !sweep_active && !sweep_birth;
  assign kept_clean = kept_any && !kept_clean_q && clean_port_idle;

  always_comb begin
    kept_entry = '0;
    for (int i = 0; i < GENERAL; i++) begin
      kept_entry |= TRK_W'(i) & {TRK_W{kept_entries[i]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count_q <= '0;
      kept_clean_q  <= 1'b0;
    end else begin
      sweep_count_q <= sweep_count_d;
      if (kept_pick != '0) begin
        kept_clean_q <= 1'b0;
      end else if (kept_clean) begin
        kept_clean_q <= 1'b1;
      end
    end
  end

  assign kept_ready = kept_any && kept_clean_q;

  // A sweep pass in S3 gets a BI if the kept entry is ready and this cycle's birth did not take it.
  assign swp_bi_avail_s3 = kept_ready && !sweep_birth && sweep_active
                        && (sweep_count_q < SWEEP_COUNT_W'(TRK_SWEEP_BI_MAX));

  // ROOM FOR THE WALKER
  // The walker offers a revisit only while this flag is high. Each pass in S1 to S3 may still take
  // an entry ahead of a pass taken in the next cycle, so all of them are counted against the room.
  // A pass two cycles behind a birth finds the next kept entry not yet cleared, so the flag is also
  // low in the cycle after a pass was in S1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_s2_q <= 1'b0;
      pass_s3_q <= 1'b0;
      bi_free_q <= 1'b1;
    end else begin
      pass_s2_q <= sweep_pass_s1;
      pass_s3_q <= pass_s2_q;
      bi_free_q <= !sweep_pass_s1
                && ((sweep_count_d + SWEEP_COUNT_W'(pass_s2_q) + SWEEP_COUNT_W'(pass_s3_q))
                    < SWEEP_COUNT_W'(TRK_SWEEP_BI_MAX));
    end
  end

  assign swp_bi_free = bi_free_q;

endmodule
