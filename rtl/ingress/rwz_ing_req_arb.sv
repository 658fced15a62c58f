// Request arbiter of one bank: the core queue heads and the bypass piece, granted with a tracker credit.
module rwz_ing_req_arb
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CORE QUEUE HEADS
    input  logic      [NUM_CORES-1:0] core_bid,   // head valid and not held
    input  logic      [NUM_CORES-1:0] core_prio,  // the core drains ahead of the others
    input  core_req_t [NUM_CORES-1:0] core_head,
    output logic      [NUM_CORES-1:0] core_pop,

    // BYPASS PIECE
    input  logic       piece_valid,
    input  byp_piece_t piece,
    output logic       piece_ready,

    // STAGE A
    output logic     req_valid,
    output ing_req_t req,
    input  logic     req_ready   // stage A takes the offer, a tracker credit included
);

  localparam int unsigned REQUESTERS = NUM_CORES + 1;
  localparam int unsigned PIECE = NUM_CORES;
  localparam int unsigned REQUESTER_W = $clog2(REQUESTERS);

  logic [REQUESTERS-1:0] bid;
  logic [REQUESTERS-1:0] bid_prio;
  logic [REQUESTERS-1:0] arb_req;
  logic [REQUESTERS-1:0] grant;
  // the top index bit only tells the piece apart, which grant[PIECE] already does
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REQUESTER_W-1:0] grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_valid;
  logic moved;
  core_req_t core_offer;

  // DRAIN PRIORITY
  // Prioritised cores mask everyone else, the piece included, while one of them bids.
  assign bid = {piece_valid, core_bid};
  assign bid_prio = {1'b0, core_bid & core_prio};
  assign arb_req = (bid_prio != '0) ? bid_prio : bid;

  // Pieces are the seventeenth requester of the round robin, so while both sides wait a piece gets
  // at least one grant in every seventeen and the cores the rest.
  rwz_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (req_ready),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  assign moved = grant_valid && req_ready;
  assign core_pop = grant[NUM_CORES-1:0] & {NUM_CORES{moved}};
  assign piece_ready = grant[PIECE] && req_ready;

  // OFFER
  always_comb begin
    core_offer = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      core_offer |= {$bits(core_req_t) {grant[c]}} & core_head[c];
    end
  end

  assign req_valid = grant_valid;

  always_comb begin
    if (grant[PIECE]) begin
      req = '{
          byp: 1'b1,
          byp_write: piece.write,
          piece: piece.piece,
          core: '0,
          opcode: REQ_READ_SHARED,
          id: '0,
          line: piece.line
      };
    end else begin
      req = '{
          byp: 1'b0,
          byp_write: 1'b0,
          piece: '0,
          core: grant_idx[CORE_W-1:0],
          opcode: core_offer.opcode,
          id: core_offer.id,
          line: core_offer.addr
      };
    end
  end

endmodule
