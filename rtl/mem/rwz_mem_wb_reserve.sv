// Free writeback slots held ready for the two S3 lanes and the beat writers.
module rwz_mem_wb_reserve
  import rwz_pkg::*;
#(
    localparam int unsigned LANES = 2,
    localparam int unsigned RESERVES = LANES + 1  // one register per lane, then the beat writers'
) (
    input logic clk,
    input logic rst_n,
    input logic live,   // live after first edge

    input logic [WB_SLOTS-1:0] slot_taken,

    // BEAT WRITERS
    input  logic     writer_take,   // a beat 0 takes writer_slot in this cycle
    output logic     writer_valid,
    output wb_slot_t writer_slot,

    // S3 LANES
    input  logic     [LANES-1:0] lane_may_take,  // the lane's S3 op is one that can take a slot
    input  logic     [LANES-1:0] lane_take,
    output logic     [LANES-1:0] offer_valid,
    output wb_slot_t [LANES-1:0] offer_slot
);

  localparam int unsigned WRITER = LANES;
  localparam int unsigned RANK_W = $clog2(RESERVES);
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = WB_SLOTS / GROUP_SIZE;
  localparam logic [WB_SLOTS-1:0] UPPER_HALF = {{(WB_SLOTS / 2) {1'b1}}, {(WB_SLOTS / 2) {1'b0}}};
  localparam int unsigned RANKS = 1 << RANK_W;  // picks padded, so a rank never reads past the end

  typedef logic [WB_SLOTS-1:0] slot_vec_t;

  function automatic wb_slot_t encode_slot(input slot_vec_t onehot);
    encode_slot = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (onehot[i]) begin
        encode_slot |= wb_slot_t'(i);
      end
    end
  endfunction

  // Lowest set bit, found per group of eight and across the groups with constant masks, so every output
  // is a shallow tree rather than a ripple through all slots.
  function automatic slot_vec_t lowest(input slot_vec_t vec);
    logic [GROUPS-1:0] group_any;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = (vec[group*GROUP_SIZE+:GROUP_SIZE] != '0);
    end
    for (int group = 0; group < GROUPS; group++) begin
      for (int member = 0; member < GROUP_SIZE; member++) begin
        lowest[group*GROUP_SIZE+member] = vec[group*GROUP_SIZE+member] &&
            ((group_any & ((GROUPS'(1) << group) - GROUPS'(1))) == '0) &&
            ((vec[group*GROUP_SIZE+:GROUP_SIZE] & ((GROUP_SIZE'(1) << member) - GROUP_SIZE'(1))) == '0);
      end
    end
  endfunction

  logic [RESERVES-1:0] valid_q;
  wb_slot_t [RESERVES-1:0] slot_q;
  logic [RESERVES-1:0] used;
  logic [RESERVES-1:0] load;
  logic move_open;  // the writers' slot may move into a lane register
  logic [LANES-1:0] move;
  logic [RESERVES-1:0] move_in;  // padded, so every register reads a flag
  logic [RESERVES-1:0][RANK_W-1:0] rank;
  slot_vec_t reserved;
  slot_vec_t avail;
  slot_vec_t pick_first;
  slot_vec_t pick_second;
  slot_vec_t pick_third;
  logic [RANKS-1:0] pick_valid;
  wb_slot_t [RANKS-1:0] pick_slot;

  // OFFERS
  // A lane whose register is empty is offered the other lane's slot while the other lane's S3 op cannot
  // take one. Two lanes that may both take see only their own registers, so one slot is never taken twice
  // as long as every take comes with its lane's may-take flag. The offers are a few gates from registers,
  // and the take valid still only selects which register reloads.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_offer
    localparam int unsigned OTHER = LANES - 1 - lane;

    assign offer_valid[lane] = valid_q[lane] || (valid_q[OTHER] && !lane_may_take[OTHER]);
    assign offer_slot[lane] = valid_q[lane] ? slot_q[lane] : slot_q[OTHER];
    assign used[lane] = (lane_take[lane] && valid_q[lane]) || (lane_take[OTHER] && !valid_q[OTHER]);
  end

  assign used[WRITER] = writer_take;
  assign writer_valid = valid_q[WRITER];
  assign writer_slot  = slot_q[WRITER];

  // PICKS
  // Slots are picked a cycle ahead from those neither taken nor held here, so no slot is handed out twice
  // and the late S3 take valid only decides which register reloads. The three picks are found side by
  // side: the lowest free slot, the highest, and the lowest of the upper half. The third counts only when
  // it differs from both, which may leave a register empty for a cycle while few slots are free.
  always_comb begin
    reserved = '0;
    for (int r = 0; r < RESERVES; r++) begin
      if (valid_q[r]) begin
        reserved[slot_q[r]] = 1'b1;
      end
    end
  end

  assign avail = ~slot_taken & ~reserved;
  assign pick_first = lowest(avail);
  assign pick_second = {<<{lowest({<<{avail}})}};
  assign pick_third = lowest(avail & UPPER_HALF);
  always_comb begin
    pick_valid = '0;
    pick_slot = '0;
    pick_valid[0] = (avail != '0);
    pick_valid[1] = (pick_second != pick_first);
    pick_valid[2] = (pick_third != '0) && (pick_third != pick_first) && (pick_third != pick_second);
    pick_slot[0] = encode_slot(pick_first);
    pick_slot[1] = encode_slot(pick_second);
    pick_slot[2] = encode_slot(pick_third);
  end

  // KEPT SLOTS
  // The lane registers reload ahead of the writers' one, and once no other slot is free the writers'
  // slot moves into an empty lane register, so the writers use at most 62 slots and the last free ones go
  // to the lanes.
  assign move_open = valid_q[WRITER] && !writer_take && !pick_valid[0];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_move
    assign move[lane] = move_open && !valid_q[lane] &&
        ((~valid_q[LANES-1:0] & LANES'((1 << lane) - 1)) == '0);
  end

  assign move_in = {1'b0, move};

  // REGISTERS
  // Each reloading register takes the next pick in order, so two never load the same slot.
  assign load = ~valid_q | used | {(move != '0), LANES'(0)};

  always_comb begin
    for (int r = 0; r < RESERVES; r++) begin
      rank[r] = '0;
      for (int older = 0; older < r; older++) begin
        rank[r] += RANK_W'(load[older]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int r = 0; r < RESERVES; r++) begin
        if (load[r]) begin
          valid_q[r] <= live && (pick_valid[rank[r]] || move_in[r]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RESERVES; r++) begin
      if (load[r]) begin
        slot_q[r] <= move_in[r] ? slot_q[WRITER] : pick_slot[rank[r]];
      end
    end
  end

endmodule
