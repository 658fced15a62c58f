// Stage A of one bank's snoop-filter pipeline.
module rwz_sf_stage_a
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // SOURCES
    input  logic                        ing_pipe_req_valid,
    input  ing_req_t                    ing_pipe_req,
    output logic                        pipe_ing_req_ready,
    input  logic                        ing_pipe_rel_valid,
    input  ing_rel_t                    ing_pipe_rel,
    output logic                        pipe_ing_rel_ready,
    input  logic                        trk_pipe_replay_valid,
    input  trk_replay_t                 trk_pipe_replay,
    output logic                        pipe_trk_replay_ready,
    input  logic        [SUBARRAYS-1:0] swp_pipe_pass_valid,
    input  row_idx_t    [SUBARRAYS-1:0] swp_pipe_pass_row,
    input  logic        [SUBARRAYS-1:0] swp_pipe_pass_force,
    output logic        [SUBARRAYS-1:0] pipe_swp_pass_ready,

    // ADMISSION
    input  logic       trk_pipe_credit,
    input  trk_idx_t   trk_pipe_alloc_entry,
    output logic       pipe_trk_alloc_valid,
    output trk_alloc_t pipe_trk_alloc,

    // DOMAIN POLICY
    input logic dec_pipe_strict,

    // LLC POOL
    input  logic          [SUBARRAYS-1:0] llc_pipe_pool_ready,
    input  logic                          llc_pass,              // passes are LLC maintenance
    output llc_pool_cnt_t [SUBARRAYS-1:0] pipe_llc_pool_take_a,
    output llc_pool_cnt_t [          1:0] lane_pool_a,

    // OPS INTO S1
    output logic   [1:0] lane_valid_a,
    output sf_op_t [1:0] lane_op_a,
    output logic   [1:0] lane_rel_a,    // the lane takes the release
    output sf_op_t       rel_op_a,
    output sf_op_t [1:0] lane_other_a   // the lane's op when it takes no release
);

  localparam int unsigned REL_RUN_W = 2;
  localparam int unsigned PASS_WAIT_W = 3;
  localparam logic [REL_RUN_W-1:0] REL_RUN_MAX = REL_RUN_W'(2);
  localparam logic [PASS_WAIT_W-1:0] PASS_WAIT_MAX = PASS_WAIT_W'(6);
  localparam int unsigned TRAFFIC = 0;
  localparam int unsigned SECOND = 1;

  typedef enum logic [1:0] {
    PICK_NONE  = 2'd0,
    PICK_REL   = 2'd1,
    PICK_OTHER = 2'd2   // traffic op and second-lane pass
  } pick_e;

  // CANDIDATES
  logic rel_offer;
  logic replay_offer;
  logic req_offer;
  logic traffic_offer;
  logic [SUBARRAYS-1:0] pass_offer;
  logic [SUBARRAYS-1:0] pass_urgent;
  logic rel_sub;
  logic traffic_sub;
  logic any_pass;

  logic [REL_RUN_W-1:0] rel_run_q;
  logic [PASS_WAIT_W-1:0] pass_wait_q;
  logic pass_gap_q;
  logic pass_turn_q;
  logic rel_yield;
  logic wait_force;
  logic pass_force;
  logic force_sub;

  pick_e traffic_pick;
  pick_e second_pick;
  logic pass_sub;

  // An op is offered only while its sub-array's data queue has room for what its S4 may push.
  // Evicts and filter sweep passes push nothing and never wait for the pool.
  logic rel_pool_ok;
  logic replay_sub;
  logic req_sub;

  assign rel_sub = ing_pipe_rel.line[LINE_SET_LSB];
  assign replay_sub = trk_pipe_replay.line[LINE_SET_LSB];
  assign req_sub = ing_pipe_req.line[LINE_SET_LSB];
  assign rel_pool_ok = (ing_pipe_rel.opcode == REL_EVICT) || llc_pipe_pool_ready[rel_sub];

  assign rel_offer = init_done && ing_pipe_rel_valid && rel_pool_ok;
  assign replay_offer = init_done && trk_pipe_replay_valid;
  assign req_offer = init_done && ing_pipe_req_valid && trk_pipe_credit;
  assign traffic_offer = replay_offer ? llc_pipe_pool_ready[replay_sub] :
                                        (req_offer && llc_pipe_pool_ready[req_sub]);
  assign traffic_sub = replay_offer ? replay_sub : req_sub;

  // The walker issues at most one set every two cycles, and the gap also bounds a release's wait.
  assign pass_offer = (init_done && !pass_gap_q) ?
      (swp_pipe_pass_valid & (llc_pass ? llc_pipe_pool_ready : '1)) : '0;
  assign any_pass = |pass_offer;

  // after two releases in a row in the traffic lane, a waiting replay or request goes next
  assign rel_yield = (rel_run_q == REL_RUN_MAX) && traffic_offer;

  // a pass that has waited too long takes the traffic lane's sub-array
  assign wait_force = (pass_wait_q >= PASS_WAIT_MAX) && traffic_offer &&
                      pass_offer[traffic_sub] && !pass_offer[!traffic_sub];

  // A cursor at its lag limit takes its own sub-array whatever the traffic lane wants. With both
  // at the limit they alternate, so neither waits more than one pass cycle.
  assign pass_urgent = pass_offer & swp_pipe_pass_force;
  assign pass_force = (|pass_urgent) || wait_force;

  always_comb begin
    if (&pass_urgent) begin
      force_sub = pass_turn_q;
    end else if (|pass_urgent) begin
      force_sub = pass_urgent[1];
    end else begin
      force_sub = traffic_sub;
    end
  end

  // PASS SUB-ARRAY
  // A forced pass takes its own sub-array, and a pass beside a traffic op the other one. With the
  // traffic lane idle the pass avoids the release's sub-array where it can, else it goes by turn.
  // The release comes last out of the ingress arbiter, so it drives only the final select here, on
  // the way to the walker's ready.
  logic pass_sub_fixed;
  logic pass_sub_by_rel;
  logic pass_sub_by_turn;

  assign pass_sub_fixed   = pass_force ? force_sub : !traffic_sub;
  assign pass_sub_by_rel  = rel_sub ? !pass_offer[0] : pass_offer[1];
  assign pass_sub_by_turn = pass_offer[pass_turn_q] ? pass_turn_q : !pass_turn_q;
  assign pass_sub = (pass_force || traffic_offer) ? pass_sub_fixed :
                    (rel_offer ? pass_sub_by_rel : pass_sub_by_turn);

  // LANE CHOICE
  // Sub-arrays are single-ported, so the two lanes always work on different ones. A release goes to
  // the second lane when its sub-array is free there, else to the traffic lane ahead of requests.
  always_comb begin
    traffic_pick = PICK_NONE;
    second_pick  = PICK_NONE;
    if (pass_force) begin
      // The traffic op on the forced sub-array waits a cycle. The lane left free goes to a release
      // of the other sub-array ahead of a traffic op there, as without the pass, so the release
      // test does not wait for the traffic op's sub-array.
      second_pick = PICK_OTHER;
      if (rel_offer && (rel_sub != force_sub) && !rel_yield) begin
        traffic_pick = PICK_REL;
      end else if (traffic_offer && (traffic_sub != force_sub)) begin
        traffic_pick = PICK_OTHER;
      end
    end else if (traffic_offer) begin
      if (rel_offer && (rel_sub == traffic_sub) && !rel_yield) begin
        traffic_pick = PICK_REL;
      end else begin
        traffic_pick = PICK_OTHER;
      end
      if (pass_offer[!traffic_sub]) begin
        second_pick = PICK_OTHER;
      end else if (rel_offer && (rel_sub != traffic_sub)) begin
        second_pick = PICK_REL;
      end
    end else if (any_pass) begin
      second_pick = PICK_OTHER;
      if (rel_offer && (rel_sub != pass_sub)) begin
        traffic_pick = PICK_REL;
      end
    end else if (rel_offer) begin
      traffic_pick = PICK_REL;
    end
  end

  // HANDSHAKES
  logic rel_take;
  logic replay_take;
  logic req_take;
  logic pass_take;

  assign rel_take    = (traffic_pick == PICK_REL) || (second_pick == PICK_REL);
  assign replay_take = (traffic_pick == PICK_OTHER) && replay_offer;
  assign req_take    = (traffic_pick == PICK_OTHER) && !replay_offer;
  // the same as a second-lane pick of the pass, without the release
  assign pass_take   = pass_force || (traffic_offer ? pass_offer[!traffic_sub] : any_pass);

  assign pipe_ing_rel_ready    = rel_take;
  assign pipe_trk_replay_ready = replay_take;
  assign pipe_ing_req_ready    = req_take;

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      pipe_swp_pass_ready[sub] = pass_take && (pass_sub == 1'(sub));
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_run_q <= '0;
    end else if (traffic_pick == PICK_REL) begin
      rel_run_q <= (rel_run_q == REL_RUN_MAX) ? REL_RUN_MAX : rel_run_q + 1'b1;
    end else begin
      rel_run_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_wait_q <= '0;
      pass_gap_q  <= 1'b0;
      pass_turn_q <= 1'b0;
    end else begin
      pass_gap_q <= pass_take;
      if (pass_take || !init_done || !(|swp_pipe_pass_valid)) begin
        pass_wait_q <= '0;
      end else if (pass_wait_q != PASS_WAIT_MAX) begin
        pass_wait_q <= pass_wait_q + 1'b1;
      end
      if (pass_take) begin
        pass_turn_q <= !pass_sub;
      end
    end
  end

  // OPS
  sf_op_t rel_op;
  sf_op_t traffic_op;
  sf_op_t pass_op;

  always_comb begin
    rel_op            = '0;
    rel_op.kind       = OP_REL;
    rel_op.core       = ing_pipe_rel.core;
    rel_op.rel_opcode = ing_pipe_rel.opcode;
    rel_op.id         = req_id_t'(ing_pipe_rel.id);
    rel_op.line       = ing_pipe_rel.line;
    rel_op.strict     = dec_pipe_strict;
    rel_op.slot       = ing_pipe_rel.slot;
  end

  always_comb begin
    traffic_op        = '0;
    traffic_op.strict = dec_pipe_strict;
    if (replay_offer) begin
      traffic_op.kind       = trk_pipe_replay.byp ? OP_BYP : OP_REQ;
      traffic_op.byp_write  = trk_pipe_replay.byp_write;
      traffic_op.piece      = trk_pipe_replay.piece;
      traffic_op.replay     = 1'b1;
      traffic_op.entry      = trk_pipe_replay.entry;
      traffic_op.core       = trk_pipe_replay.core;
      traffic_op.req_opcode = trk_pipe_replay.opcode;
      traffic_op.id         = trk_pipe_replay.id;
      traffic_op.line       = trk_pipe_replay.line;
    end else begin
      traffic_op.kind       = ing_pipe_req.byp ? OP_BYP : OP_REQ;
      traffic_op.byp_write  = ing_pipe_req.byp_write;
      traffic_op.piece      = ing_pipe_req.piece;
      traffic_op.entry      = trk_pipe_alloc_entry;
      traffic_op.core       = ing_pipe_req.core;
      traffic_op.req_opcode = ing_pipe_req.opcode;
      traffic_op.id         = ing_pipe_req.id;
      traffic_op.line       = ing_pipe_req.line;
    end
  end

  always_comb begin
    pass_op      = '0;
    pass_op.kind = OP_SWP;
    pass_op.line = line_addr_t'({swp_pipe_pass_row[pass_sub], pass_sub, BANK});
  end

  assign rel_op_a = rel_op;
  assign lane_other_a[TRAFFIC] = traffic_op;
  assign lane_other_a[SECOND] = pass_op;
  assign lane_rel_a[TRAFFIC] = (traffic_pick == PICK_REL);
  assign lane_rel_a[SECOND] = (second_pick == PICK_REL);

  assign lane_valid_a[TRAFFIC] = (traffic_pick != PICK_NONE);
  assign lane_op_a[TRAFFIC]    = (traffic_pick == PICK_REL) ? rel_op : traffic_op;
  assign lane_valid_a[SECOND]  = (second_pick != PICK_NONE);
  assign lane_op_a[SECOND]     = (second_pick == PICK_REL) ? rel_op : pass_op;

  // POOL RESERVATION
  // Places for the data ops that the op's S4 may push: a hit read or a victim read for a request or
  // piece, a victim read and the write for a WriteBack, a victim read for an LLC maintenance pass.
  llc_pool_cnt_t rel_pool;
  llc_pool_cnt_t traffic_pool;
  llc_pool_cnt_t pass_pool;

  assign rel_pool = (ing_pipe_rel.opcode == REL_WRITE_BACK) ? llc_pool_cnt_t'(2) : '0;
  assign traffic_pool = llc_pool_cnt_t'(1);
  assign pass_pool = llc_pass ? llc_pool_cnt_t'(1) : '0;

  assign lane_pool_a[TRAFFIC] = (traffic_pick == PICK_REL) ? rel_pool :
                                (traffic_pick == PICK_OTHER) ? traffic_pool : '0;
  assign lane_pool_a[SECOND] = (second_pick == PICK_REL) ? rel_pool :
                               (second_pick == PICK_OTHER) ? pass_pool : '0;

  // Each source's own sub-array bit is used, so the take skips the lane's op select.
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      pipe_llc_pool_take_a[sub] = '0;
      if (rel_take && (rel_sub == 1'(sub))) begin
        pipe_llc_pool_take_a[sub] = pipe_llc_pool_take_a[sub] | rel_pool;
      end
      if ((traffic_pick == PICK_OTHER) && (traffic_sub == 1'(sub))) begin
        pipe_llc_pool_take_a[sub] = pipe_llc_pool_take_a[sub] | traffic_pool;
      end
      if (pass_take && (pass_sub == 1'(sub))) begin
        pipe_llc_pool_take_a[sub] = pipe_llc_pool_take_a[sub] | pass_pool;
      end
    end
  end

  // ADMISSION
  always_comb begin
    pipe_trk_alloc_valid     = req_take;
    pipe_trk_alloc           = '0;
    pipe_trk_alloc.entry     = trk_pipe_alloc_entry;
    pipe_trk_alloc.byp       = ing_pipe_req.byp;
    pipe_trk_alloc.byp_write = ing_pipe_req.byp_write;
    pipe_trk_alloc.piece     = ing_pipe_req.piece;
    pipe_trk_alloc.core      = ing_pipe_req.core;
    pipe_trk_alloc.opcode    = ing_pipe_req.opcode;
    pipe_trk_alloc.id        = ing_pipe_req.id;
    pipe_trk_alloc.line      = ing_pipe_req.line;
  end

endmodule
