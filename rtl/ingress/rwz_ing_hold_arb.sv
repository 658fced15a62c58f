// Round-robin arbiter that holds its grant for a whole message.
module rwz_ing_hold_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             taken,       // granted beat taken
    input  logic             taken_last,  // that beat ends the message
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic         held_q;
  logic [N-1:0] held_grant_q;
  logic [N-1:0] arb_req;
  logic         message_done;
  logic         first_offer;

  // a held requester keeps its request up until its last beat, so it stays the only candidate
  assign arb_req = held_q ? held_grant_q : req;
  assign message_done = taken && taken_last;

  // The pointer moves past the winner at its first offer rather than when its message is taken.
  // The grants are the same, since a held winner is the only candidate, and the late taken
  // strobe from stage A no longer reaches the pointer.
  assign first_offer = grant_valid && !held_q;

  rwz_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (first_offer),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  // HOLD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_grant_q <= '0;
    end else begin
      held_q <= grant_valid && !message_done;
      if (grant_valid) begin
        held_grant_q <= grant;
      end
    end
  end

endmodule
