// Wake-up of parked tracker entries and the replay offer to stage A.
module rwz_trk_replay
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WAKE SOURCES
    input logic [TRK_GENERAL-1:0] parked,
    input logic [TRK_GENERAL-1:0] ready,  // parked and queued for replay
    input logic [TRK_GENERAL-1:0] older[TRK_GENERAL],
    input logic [TRK_GENERAL-1:0] free_match,  // matches last general free
    input logic [TRK_GENERAL-1:0] bi_free_match,  // matches last BI free
    input logic [TRK_GENERAL-1:0] bi_wait,  // parked for a BI entry
    input logic bi_available,  // BI entry free, not taken
    output logic [TRK_GENERAL-1:0] wake,

    // ENTRY FIELDS
    input line_addr_t                       entry_line[TRK_ENTRIES],
    input core_idx_t                        core      [TRK_GENERAL],
    input req_opcode_e                      opcode    [TRK_GENERAL],
    input req_id_t                          id        [TRK_GENERAL],
    input logic           [TRK_GENERAL-1:0] byp,
    input logic           [TRK_GENERAL-1:0] byp_write,
    input byp_piece_idx_t                   piece     [TRK_GENERAL],

    // OFFER
    output logic                          replay_valid,
    output trk_replay_t                   replay,
    input  logic                          replay_ready,
    output logic        [TRK_GENERAL-1:0] replay_onehot  // taken last cycle
);

  localparam int unsigned GENERAL = TRK_GENERAL;

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t wake_line;
  gen_vec_t wake_bi_line;
  gen_vec_t oldest_bi_waiter;
  gen_vec_t wake_bi_entry;
  gen_vec_t candidates;
  gen_vec_t next_offer;
  trk_replay_t next_replay;
  logic offer_load;
  logic offer_valid_q;
  gen_vec_t offer_q;
  trk_replay_t replay_q;
  gen_vec_t taken_q;

  // LINE WAKES
  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_wake_line (
      .candidates(parked & free_match),
      .older     (older),
      .oldest    (wake_line)
  );

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_wake_bi_line (
      .candidates(parked & bi_free_match),
      .older     (older),
      .oldest    (wake_bi_line)
  );

  // BI ENTRY WAKE
  // A level, not an event: while a reserved BI entry is free, the oldest entry in line for one
  // is requeued. An entry in line that is in flight will take it itself, and one that no longer
  // needs it leaves the line when it activates, so the next waiter is woken the cycle after.
  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_oldest_bi_waiter (
      .candidates(bi_wait),
      .older     (older),
      .oldest    (oldest_bi_waiter)
  );

  assign wake_bi_entry = bi_available ? (oldest_bi_waiter & parked & ~ready) : '0;
  assign wake = wake_line | wake_bi_line | wake_bi_entry;

  // OFFER
  // The offer to stage A is registered, because stage A's lane choice, and through it the release
  // ready, depends on it. The next offer leaves out the entry offered now, which is still a candidate
  // in the cycle that stage A takes it.
  assign candidates = parked & ready;

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_oldest (
      .candidates(candidates & ~offer_q),
      .older     (older),
      .oldest    (next_offer)
  );

  // The offer is one-hot, so the fields are gathered by AND-OR rather than by index.
  always_comb begin
    logic [$bits(req_opcode_e)-1:0] opcode_bits;
    next_replay = '0;
    opcode_bits = '0;
    for (int i = 0; i < GENERAL; i++) begin
      next_replay.entry |= TRK_W'(i) & {TRK_W{next_offer[i]}};
      next_replay.byp |= byp[i] && next_offer[i];
      next_replay.byp_write |= byp_write[i] && next_offer[i];
      next_replay.piece |= piece[i] & {BYP_PIECE_W{next_offer[i]}};
      next_replay.core |= core[i] & {CORE_W{next_offer[i]}};
      opcode_bits |= opcode[i] & {$bits(req_opcode_e) {next_offer[i]}};
      next_replay.id |= id[i] & {REQ_ID_W{next_offer[i]}};
      next_replay.line |= entry_line[i] & {LINE_ADDR_W{next_offer[i]}};
    end
    next_replay.opcode = req_opcode_e'(opcode_bits);
  end

  // HANDSHAKE
  // An offer stays until stage A takes it. The taken entry leaves PARKED a cycle later, and the
  // tracker counts it as waiting meanwhile.
  assign offer_load = !offer_valid_q || replay_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      replay_q <= '0;
    end else if (offer_load) begin
      offer_valid_q <= (next_offer != '0);
      offer_q <= next_offer;
      replay_q <= next_replay;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= (offer_valid_q && replay_ready) ? offer_q : '0;
    end
  end

  assign replay_valid = offer_valid_q;
  assign replay = replay_q;
  assign replay_onehot = taken_q;

endmodule
