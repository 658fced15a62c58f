// Two-level round-robin arbiter over groups of requesters.
module rwz_group_rr_arb #(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP_SIZE = 8,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,     // grant taken
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  localparam int unsigned GROUPS = N / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);

  // The index is the group and member side by side, so both counts must be powers of two.
  if ((GROUPS < 2) || (GROUPS * GROUP_SIZE != N) || ((1 << GROUP_W) != GROUPS) ||
      ((1 << MEMBER_W) != GROUP_SIZE)) begin : g_bad_size
    $error("rwz_group_rr_arb: N must be at least two groups, each a power of two");
  end

  logic [  GROUPS-1:0]                 group_any;
  logic [  GROUPS-1:0]                 group_grant;
  logic [ GROUP_W-1:0]                 group_idx;
  logic [  GROUPS-1:0][GROUP_SIZE-1:0] member_grant;
  logic [  GROUPS-1:0][  MEMBER_W-1:0] member_idx;
  logic [MEMBER_W-1:0]                 member;

  // MEMBER PICK
  // Every group picks in parallel, and a group's pointer moves only when that group wins.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_any[g] = |req[g*GROUP_SIZE+:GROUP_SIZE];

    // grant of a requesting group
    /* verilator lint_off PINCONNECTEMPTY */
    rwz_rr_arb #(
        .N(GROUP_SIZE)
    ) u_member_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req[g*GROUP_SIZE+:GROUP_SIZE]),
        .advance    (advance && group_grant[g]),
        .grant      (member_grant[g]),
        .grant_idx  (member_idx[g]),
        .grant_valid()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign grant[g*GROUP_SIZE+:GROUP_SIZE] = member_grant[g] & {GROUP_SIZE{group_grant[g]}};
  end

  // GROUP PICK
  rwz_rr_arb #(
      .N(GROUPS)
  ) u_group_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_any),
      .advance    (advance),
      .grant      (group_grant),
      .grant_idx  (group_idx),
      .grant_valid(grant_valid)
  );

  always_comb begin
    member = '0;
    for (int g = 0; g < GROUPS; g++) begin
      member = member | (member_idx[g] & {MEMBER_W{group_grant[g]}});
    end
  end

  assign grant_idx = {group_idx, member};

endmodule
