// Sweep back-invalidations held in general tracker entries.
module rwz_trk_sweep_bi
  import rwz_pkg::*;
#(
    parameter int unsigned HOLDERS_W = 2
) (
    input logic clk,
    input logic rst_n,

    // BIRTH AT S4 OF THE SECOND LANE
    input logic birth_valid,
    input logic [TRK_GENERAL-1:0] birth_onehot,
    input logic [HOLDERS_W-1:0] birth_holders,  // active holders of the line
    input logic birth_owned,
    input snp_opcode_e birth_opcode,
    input logic birth_keep,  // dirty data kept for the slice

    // ENTRIES
    input logic [TRK_GENERAL-1:0] sweep_bi,  // entries holding sweep BIs
    input logic [TRK_GENERAL-1:0] unblock,  // line entry freed
    input line_addr_t entry_line[TRK_ENTRIES],
    input core_vec_t targets[TRK_GENERAL],
    input core_idx_t owner[TRK_GENERAL],

    // SNOOP ENGINE
    input  logic                         start_busy,
    output logic                         start_valid,
    output snp_start_t                   start,
    output logic       [TRK_GENERAL-1:0] empty_onehot  // BI without targets
);

  localparam int unsigned GENERAL = TRK_GENERAL;

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t start_q;
  logic [HOLDERS_W-1:0] holders_q[GENERAL];  // line holders still to finish
  gen_vec_t blocked;
  gen_vec_t owned_q;
  gen_vec_t invalid_q;  // snoop with SnpInvalid
  gen_vec_t empty_q;
  gen_vec_t keep_q;

  gen_vec_t start_candidates;
  gen_vec_t start_pick;
  logic pick_valid;
  logic pick_empty;
  logic start_fire;
  core_vec_t pick_targets;
  core_idx_t pick_owner;
  line_addr_t pick_line;

  // START PICK
  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      blocked[i] = holders_q[i] != '0;
    end
  end

  assign start_candidates = sweep_bi & start_q & ~blocked;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      start_pick[i] = start_candidates[i]
                   && ((start_candidates & ((gen_vec_t'(1) << i) - gen_vec_t'(1))) == '0);
    end
  end

  always_comb begin
    pick_targets = '0;
    pick_owner = '0;
    pick_line = '0;
    for (int i = 0; i < GENERAL; i++) begin
      pick_targets |= targets[i] & {NUM_CORES{start_pick[i]}};
      pick_owner |= owner[i] & {CORE_W{start_pick[i]}};
      pick_line |= entry_line[i] & {LINE_ADDR_W{start_pick[i]}};
    end
  end

  assign pick_valid = start_candidates != '0;
  assign pick_empty = pick_targets == '0;
  assign start_fire = pick_valid && !pick_empty && !start_busy;
  // An empty BI is freed a cycle later, which keeps the pick off the path of the free pick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= '0;
    end else begin
      empty_q <= (pick_valid && pick_empty) ? start_pick : '0;
    end
  end

  assign empty_onehot = empty_q;

  assign start_valid  = start_fire;

  always_comb begin
    start = '0;
    for (int i = 0; i < GENERAL; i++) begin
      start.entry |= TRK_W'(i) & {TRK_W{start_pick[i]}};
    end
    start.is_bi = 1'b1;
    start.line = pick_line;
    start.opcode = ((invalid_q & start_pick) != '0) ? SNP_INVALID : SNP_SHARED;
    start.targets = pick_targets;
    start.owner_snooped = (owned_q & start_pick) != '0;
    start.owner = pick_owner;
    start.want_data = 1'b0;
    start.llc_keep = (keep_q & start_pick) != '0;
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= '0;
      holders_q <= '{default: '0};
      owned_q   <= '0;
      invalid_q <= '0;
      keep_q    <= '0;
    end else begin
      for (int i = 0; i < GENERAL; i++) begin
        if (birth_valid && birth_onehot[i]) begin
          start_q[i]   <= 1'b1;
          holders_q[i] <= birth_holders;
          owned_q[i]   <= birth_owned;
          invalid_q[i] <= birth_opcode == SNP_INVALID;
          keep_q[i]    <= birth_keep;
        end else begin
          if (start_pick[i] && (start_fire || pick_empty)) begin
            start_q[i] <= 1'b0;
          end
          if (unblock[i] && sweep_bi[i] && blocked[i]) begin
            holders_q[i] <= holders_q[i] - 1'b1;
          end
        end
      end
    end
  end

endmodule
