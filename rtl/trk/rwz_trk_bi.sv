// Reserved back-invalidation entries of the tracker.
module rwz_trk_bi
  import rwz_pkg::*;
#(
    parameter int unsigned HOLDERS_W = 2
) (
    input logic clk,
    input logic rst_n,

    // BIRTH AT S4
    input logic birth_valid,
    input logic [HOLDERS_W-1:0] birth_holders,  // active holders of the victim line
    input core_vec_t birth_targets,
    input logic birth_owned,
    input core_idx_t birth_owner,
    input snp_opcode_e birth_opcode,
    input logic birth_keep,  // dirty data kept for the slice
    output trk_idx_t birth_entry,
    output logic [TRK_BI_RESERVED-1:0] birth_onehot,
    output logic [TRK_BI_RESERVED-1:0] free_clean,  // ready to be handed out

    // LINES
    input line_addr_t bi_line[TRK_BI_RESERVED],
    input logic [TRK_BI_RESERVED-1:0] unblock,  // line entry freed

    // SNOOP ENGINE
    input  logic                             alloc_busy,
    input  logic                             start_busy,
    output logic                             clean_valid,
    output trk_idx_t                         clean_entry,
    output logic                             start_valid,
    output snp_start_t                       start,
    input  logic                             done_valid,
    input  trk_idx_t                         done_entry,
    output logic       [TRK_BI_RESERVED-1:0] ended,        // answers in, or nothing to snoop

    // LATER OP
    input logic [TRK_BI_RESERVED-1:0] later_busy,

    // STATE
    output logic      [TRK_BI_RESERVED-1:0] active,
    output core_vec_t                       targets   [TRK_BI_RESERVED],  // of active entries
    output logic                            free_valid,
    output trk_idx_t                        free_entry
);

  localparam int unsigned RESERVED = TRK_BI_RESERVED;

  typedef logic [RESERVED-1:0] bi_vec_t;

  bi_vec_t active_q;
  bi_vec_t clean_q;  // clear in the snoop engine
  bi_vec_t start_q;  // snoop still to start
  bi_vec_t ended_q;  // snoop over, later op still running
  bi_vec_t keep_q;
  logic [HOLDERS_W-1:0] holders_q[RESERVED];  // line holders still to finish
  bi_vec_t blocked;
  core_vec_t targets_q[RESERVED];
  logic [RESERVED-1:0] owned_q;
  core_idx_t owner_q[RESERVED];
  snp_opcode_e opcode_q[RESERVED];

  bi_vec_t done_onehot;
  bi_vec_t start_candidates;
  bi_vec_t start_pick;
  bi_vec_t clean_candidates;
  bi_vec_t clean_pick;
  bi_vec_t end_onehot;
  bi_vec_t free_onehot;
  logic pick_empty;
  logic pick_keep;
  logic start_fire;
  logic empty_fire;
  core_vec_t pick_targets;
  logic pick_owned;
  logic pick_opcode;
  core_idx_t pick_owner;
  line_addr_t pick_line;

  function automatic bi_vec_t lowest_bi(input bi_vec_t candidates);
    bi_vec_t pick;
    pick = '0;
    for (int i = RESERVED - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        pick = '0;
        pick[i] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic trk_idx_t entry_of(input bi_vec_t onehot);
    trk_idx_t entry;
    entry = '0;
    for (int i = 0; i < RESERVED; i++) begin
      entry |= TRK_W'(TRK_GENERAL + i) & {TRK_W{onehot[i]}};
    end
    return entry;
  endfunction

  // HAND-OUT
  assign free_clean   = ~active_q & clean_q;
  assign birth_onehot = birth_valid ? lowest_bi(free_clean) : '0;
  assign birth_entry  = entry_of(lowest_bi(free_clean));

  // SNOOP START
  // A BI with no target has nothing to snoop and ends at once.
  always_comb begin
    for (int i = 0; i < RESERVED; i++) begin
      done_onehot[i] = done_valid && (done_entry == TRK_W'(TRK_GENERAL + i));
    end
  end

  always_comb begin
    for (int i = 0; i < RESERVED; i++) begin
      blocked[i] = holders_q[i] != '0;
    end
  end

  assign start_candidates = active_q & start_q & ~blocked;
  assign start_pick = lowest_bi(start_candidates);

  always_comb begin
    pick_targets = '0;
    pick_owned = 1'b0;
    pick_opcode = 1'b0;
    pick_owner = '0;
    pick_line = '0;
    pick_keep = 1'b0;
    for (int i = 0; i < RESERVED; i++) begin
      pick_keep |= keep_q[i] && start_pick[i];
      pick_targets |= targets_q[i] & {NUM_CORES{start_pick[i]}};
      pick_owned |= owned_q[i] && start_pick[i];
      pick_opcode |= (opcode_q[i] == SNP_INVALID) && start_pick[i];
      pick_owner |= owner_q[i] & {CORE_W{start_pick[i]}};
      pick_line |= bi_line[i] & {LINE_ADDR_W{start_pick[i]}};
    end
  end

  assign pick_empty  = (pick_targets == '0);
  assign start_fire  = (start_candidates != '0) && !start_busy && !pick_empty;
  assign empty_fire  = (start_candidates != '0) && !start_busy && pick_empty;

  assign start_valid = start_fire;
  always_comb begin
    start = '0;
    start.entry = entry_of(start_pick);
    start.is_bi = 1'b1;
    start.line = pick_line;
    start.opcode = pick_opcode ? SNP_INVALID : SNP_SHARED;
    start.targets = pick_targets;
    start.owner_snooped = pick_owned;
    start.owner = pick_owner;
    start.want_data = 1'b0;
    start.llc_keep = pick_keep;
  end

  // FREE
  // A BI that hit the slice frees only once its kept data is written into the way. One BI frees
  // per cycle, so the free compare sees one line per cycle.
  assign end_onehot = done_onehot | (empty_fire ? start_pick : '0);
  assign ended = end_onehot;
  assign free_onehot = lowest_bi((ended_q | end_onehot) & active_q & ~later_busy);
  assign free_valid = (free_onehot != '0);
  assign free_entry = entry_of(free_onehot);

  // CLEAN-UP
  // The snoop engine has one alloc port, taken by the request that activates in S4, so a BI
  // entry is cleared after it frees, in a cycle where that port is idle.
  assign clean_candidates = ~active_q & ~clean_q;
  assign clean_pick = lowest_bi(clean_candidates);
  assign clean_valid = (clean_candidates != '0) && !alloc_busy;
  assign clean_entry = entry_of(clean_pick);

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      clean_q   <= '1;
      start_q   <= '0;
      ended_q   <= '0;
      holders_q <= '{default: '0};
    end else begin
      for (int i = 0; i < RESERVED; i++) begin
        if (birth_onehot[i]) begin
          active_q[i]  <= 1'b1;
          start_q[i]   <= 1'b1;
          ended_q[i]   <= 1'b0;
          holders_q[i] <= birth_holders;
        end else begin
          ended_q[i] <= (ended_q[i] || end_onehot[i]) && !free_onehot[i];
          if (free_onehot[i]) begin
            active_q[i] <= 1'b0;
            clean_q[i]  <= 1'b0;
          end else if (clean_valid && clean_pick[i]) begin
            clean_q[i] <= 1'b1;
          end
          if (start_pick[i] && (start_fire || empty_fire)) begin
            start_q[i] <= 1'b0;
          end
          if (unblock[i] && active_q[i] && blocked[i]) begin
            holders_q[i] <= holders_q[i] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RESERVED; i++) begin
      if (birth_onehot[i]) begin
        targets_q[i] <= birth_targets;
        owned_q[i]   <= birth_owned;
        owner_q[i]   <= birth_owner;
        opcode_q[i]  <= birth_opcode;
        keep_q[i]    <= birth_keep;
      end
    end
  end

  assign active = active_q;

  always_comb begin
    for (int i = 0; i < RESERVED; i++) begin
      targets[i] = targets_q[i] & {NUM_CORES{active_q[i]}};
    end
  end

endmodule
