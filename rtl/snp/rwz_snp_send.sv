// Snoop offer of one core.
module rwz_snp_send
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // PENDING SENDS
    input  trk_vec_t                      send_pending,
    input  line_addr_t  [TRK_ENTRIES-1:0] entry_line,
    input  snp_opcode_e [TRK_ENTRIES-1:0] entry_opcode,
    output trk_vec_t                      send_taken,    // entry loaded into the offer
    output trk_vec_t                      send_done,     // snoop taken by the port

    // OFFER
    output logic      snp_valid,
    output core_snp_t snp,
    input  logic      snp_ready
);

  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = TRK_ENTRIES / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);

  trk_vec_t                                   pick_grant;
  trk_idx_t                                   pick_entry;
  logic                                       pick_valid;
  logic                                       load;
  line_addr_t                                 pick_line;
  snp_opcode_e                                pick_opcode;
  logic                                       offer_valid_q;
  core_snp_t                                  offer_q;

  // GROUPED PICK
  logic        [  GROUPS-1:0]                 group_any;
  logic        [  GROUPS-1:0]                 group_grant;
  logic        [ GROUP_W-1:0]                 group_idx;
  logic        [  GROUPS-1:0][GROUP_SIZE-1:0] member_grant;
  logic        [  GROUPS-1:0][  MEMBER_W-1:0] member_idx;
  logic        [MEMBER_W-1:0]                 pick_member;

  // NEXT ENTRY
  // Round robin over groups of eight entries, then within the chosen group, so no priority chain is
  // wider than eight. Each group's pointer moves only when that group wins.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_any[g] = |send_pending[g*GROUP_SIZE+:GROUP_SIZE];

    // grant of a requesting group
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_rr_arb #(
        .N(GROUP_SIZE)
    ) u_member_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (send_pending[g*GROUP_SIZE+:GROUP_SIZE]),
        .advance    (load && group_grant[g]),
        .grant      (member_grant[g]),
        .grant_idx  (member_idx[g]),
        .grant_valid()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign pick_grant[g*GROUP_SIZE+:GROUP_SIZE] = member_grant[g] & {GROUP_SIZE{group_grant[g]}};
  end

  rwz_rr_arb #(
      .N(GROUPS)
  ) u_group_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_any),
      .advance    (load),
      .grant      (group_grant),
      .grant_idx  (group_idx),
      .grant_valid(pick_valid)
  );

  always_comb begin
    pick_member = '0;
    for (int g = 0; g < GROUPS; g++) begin
      pick_member = pick_member | (member_idx[g] & {MEMBER_W{group_grant[g]}});
    end
  end

  assign pick_entry = {group_idx, pick_member};

  // The send bit clears when the entry enters the offer register, so the pending vector never
  // holds the entry on offer and a new pick can load in the cycle the old offer is taken.
  assign load = pick_valid && (!offer_valid_q || snp_ready);
  assign send_taken = load ? pick_grant : '0;

  always_comb begin
    pick_line   = '0;
    pick_opcode = SNP_SHARED;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      pick_line = pick_line | (entry_line[e] & {LINE_ADDR_W{pick_grant[e]}});
      if (pick_grant[e] && (entry_opcode[e] == SNP_INVALID)) begin
        pick_opcode = SNP_INVALID;
      end
    end
  end

  // OFFER REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (load) begin
      offer_valid_q <= 1'b1;
    end else if (snp_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      offer_q.opcode <= pick_opcode;
      offer_q.tag    <= {BANK, pick_entry};
      offer_q.addr   <= pick_line;
    end
  end

  assign snp_valid = offer_valid_q;
  assign snp       = offer_q;

  always_comb begin
    send_done = '0;
    send_done[offer_q.tag[TRK_W-1:0]] = offer_valid_q && snp_ready;
  end

endmodule
