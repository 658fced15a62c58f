// Response offer and deferred memory reads of the tracker.
module rwz_trk_offer
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ENTRIES
    input logic [TRK_GENERAL-1:0] rsp_ready,  // request ready to respond
    input logic [TRK_GENERAL-1:0] read_wanted,
    input logic [TRK_GENERAL-1:0] older[TRK_GENERAL],
    input line_addr_t entry_line[TRK_ENTRIES],
    input core_idx_t core[TRK_GENERAL],
    input rsp_opcode_e rsp_opcode[TRK_GENERAL],
    input req_id_t id[TRK_GENERAL],
    input logic [TRK_GENERAL-1:0] read_err,
    input logic [TRK_GENERAL-1:0] byp,
    input byp_piece_idx_t piece[TRK_GENERAL],

    // MEMORY MASTER
    output logic                          mem_rd_valid,
    output mem_rd_req_t                   mem_rd,
    input  logic                          mem_rd_ready,
    output logic        [TRK_GENERAL-1:0] read_load_onehot,

    // RESPONSE ROUTER
    output logic                           rsp_valid,
    output rtr_rsp_req_t                   rsp,
    input  logic                           rtr_rsp_ready,
    input  core_vec_t                      rtr_core_ready,
    output logic         [TRK_GENERAL-1:0] rsp_load_onehot
);

  localparam int unsigned GENERAL = TRK_GENERAL;

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t read_grant;
  logic read_load;
  logic read_push;
  logic read_pop;
  logic [1:0] read_count_q;
  logic read_head_q;
  logic read_tail_q;
  mem_rd_req_t read_slot_q[2];
  mem_rd_req_t read_fields;

  core_vec_t core_free;
  gen_vec_t rsp_candidates;
  gen_vec_t rsp_grant;
  logic rsp_grant_valid;
  logic rsp_load;
  logic rsp_valid_q;
  rtr_rsp_req_t rsp_q;
  rtr_rsp_req_t rsp_fields;

  // DEFERRED MEMORY READ
  // Reads wait in a two-slot queue, so a slot is loaded whenever one is free and the memory
  // master's late ready moves only the head pointer and the count.
  assign read_load = read_count_q != 2'd2;
  assign read_push = read_load && (read_wanted != '0);
  assign read_pop = (read_count_q != 2'd0) && mem_rd_ready;

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_read_oldest (
      .candidates(read_wanted),
      .older     (older),
      .oldest    (read_grant)
  );

  assign read_load_onehot = read_load ? read_grant : '0;

  always_comb begin
    read_fields = '0;
    for (int i = 0; i < GENERAL; i++) begin
      read_fields.entry |= TRK_W'(i) & {TRK_W{read_grant[i]}};
      read_fields.byp |= byp[i] && read_grant[i];
      read_fields.piece |= piece[i] & {BYP_PIECE_W{read_grant[i]}};
      read_fields.line |= entry_line[i] & {LINE_ADDR_W{read_grant[i]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= 2'd0;
      read_head_q <= 1'b0;
      read_tail_q <= 1'b0;
    end else begin
      read_count_q <= read_count_q + {1'b0, read_push} - {1'b0, read_pop};
      if (read_pop) begin
        read_head_q <= !read_head_q;
      end
      if (read_push) begin
        read_tail_q <= !read_tail_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (read_push && (read_tail_q == 1'(i))) begin
        read_slot_q[i] <= read_fields;
      end
    end
  end

  assign mem_rd_valid = read_count_q != 2'd0;
  assign mem_rd = read_slot_q[read_head_q];

  // RESPONSE OFFER
  // The offer is chosen a cycle ahead from the cores that are free now, and the core just
  // served is left out because its buffer fills at the end of this cycle.
  assign core_free = rtr_core_ready & ~((rsp_valid_q ? core_vec_t'(1) : core_vec_t'(0)) << rsp_q.core);
  assign rsp_load = !rsp_valid_q || rtr_rsp_ready;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      rsp_candidates[i] = rsp_ready[i] && core_free[core[i]];
    end
  end

  rwz_trk_oldest #(
      .ENTRIES(GENERAL)
  ) u_rsp_oldest (
      .candidates(rsp_candidates),
      .older     (older),
      .oldest    (rsp_grant)
  );

  assign rsp_grant_valid = rsp_candidates != '0;
  assign rsp_load_onehot = rsp_load ? rsp_grant : '0;

  always_comb begin
    logic [$bits(rsp_opcode_e)-1:0] opcode_bits;
    rsp_fields  = '0;
    opcode_bits = '0;
    for (int i = 0; i < GENERAL; i++) begin
      rsp_fields.entry |= TRK_W'(i) & {TRK_W{rsp_grant[i]}};
      rsp_fields.core |= core[i] & {CORE_W{rsp_grant[i]}};
      opcode_bits |= rsp_opcode[i] & {$bits(rsp_opcode_e) {rsp_grant[i]}};
      rsp_fields.id |= id[i] & {REQ_ID_W{rsp_grant[i]}};
      rsp_fields.err |= read_err[i] && rsp_grant[i];
    end
    rsp_fields.opcode = rsp_opcode_e'(opcode_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else if (rsp_load) begin
      rsp_valid_q <= rsp_grant_valid;
      if (rsp_grant_valid) begin
        rsp_q <= rsp_fields;
      end
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp = rsp_q;

endmodule
