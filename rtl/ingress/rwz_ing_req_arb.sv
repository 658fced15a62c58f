// Request arbiter of one bank.
module rwz_ing_req_arb
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CORE QUEUE HEADS
    input  logic      [NUM_CORES-1:0] core_bid,   // head valid and not held
    input  logic      [NUM_CORES-1:0] core_prio,  // drain priority per core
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
  function automatic logic [REQUESTERS-1:0] prefix_or(logic [REQUESTERS-1:0] bits);
    logic [REQUESTERS-1:0] result;
    result = bits;
    for (int shift = 1; shift < REQUESTERS; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  logic [REQUESTERS-1:0] mask_q;
  logic [REQUESTERS-1:0] mask_next_q;
  logic                  taken_q;
  logic [REQUESTERS-1:0] mask;
  logic [REQUESTERS-1:0] req_masked;
  logic [REQUESTERS-1:0] masked_prefix;
  logic [REQUESTERS-1:0] plain_prefix;
  logic                  masked_any;

  // POINTER
  // Stage A's ready comes late, so the pointer past each winner is kept in a flop every cycle and
  // taken into use in the next cycle when the grant turned out to be taken. The grants are those of
  // a pointer that moves in the cycle of the take.
  assign mask = taken_q ? mask_next_q : mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q      <= '1;
      mask_next_q <= '1;
      taken_q     <= 1'b0;
    end else begin
      mask_q      <= mask;
      mask_next_q <= (masked_any ? masked_prefix : plain_prefix) << 1;
      taken_q     <= req_ready && grant_valid;
    end
  end

  // PICK
  assign req_masked = arb_req & mask;
  assign masked_prefix = prefix_or(req_masked);
  assign plain_prefix = prefix_or(arb_req);
  assign masked_any = masked_prefix[REQUESTERS-1];
  assign grant_valid = plain_prefix[REQUESTERS-1];
  assign grant = masked_any ? (req_masked & ~(masked_prefix << 1)) :
      (arb_req & ~(plain_prefix << 1));

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < REQUESTERS; i++) begin
      grant_idx = grant_idx | (REQUESTER_W'(i) & {REQUESTER_W{grant[i]}});
    end
  end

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
