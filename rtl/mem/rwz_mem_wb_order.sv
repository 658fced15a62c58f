// Memory write order of one bank's writeback slots.
module rwz_mem_wb_order
  import rwz_pkg::*;
#(
    localparam int unsigned LANES = 2,
    localparam int unsigned DEP_PORTS = LANES + 1  // beat stage, then one join port per lane
) (
    input logic clk,
    input logic rst_n,

    // JOINS
    input logic                   alloc_join,                 // staged beat 0 that is not kept
    input wb_slot_t               alloc_slot,
    input line_addr_t             alloc_line,
    input logic       [LANES-1:0] pipe_mem_wb_take_valid_s3,
    input wb_take_t   [LANES-1:0] pipe_mem_wb_take_s3,
    input wb_slot_t   [LANES-1:0] offer_slot,                 // slot of a take
    input logic       [LANES-1:0] pipe_mem_wb_join_valid_s3,
    input wb_join_t   [LANES-1:0] pipe_mem_wb_join_s3,

    // SLOT TABLE
    input  logic       [ WB_SLOTS-1:0] slot_tail,      // youngest joined write of its line
    input  line_addr_t [ WB_SLOTS-1:0] slot_line,
    input  logic       [ WB_SLOTS-1:0] free_onehot,    // released in this cycle
    output logic       [DEP_PORTS-1:0] dep_valid,      // joining in this cycle
    output wb_slot_t   [DEP_PORTS-1:0] dep_slot,
    output line_addr_t [DEP_PORTS-1:0] dep_line,
    output logic       [DEP_PORTS-1:0] dep_found,      // waits for an earlier write's B
    output wb_slot_t   [DEP_PORTS-1:0] dep_on,
    output logic       [    LANES-1:0] take_valid,     // victim or maintenance slot joining
    output logic       [ WB_SLOTS-1:0] joined_onehot,
    output logic       [ WB_SLOTS-1:0] tail_onehot,
    output logic       [ WB_SLOTS-1:0] tail_clear,

    // READ CHECK
    input  line_addr_t s3_check_line,
    output logic       s3_check_hit,
    output wb_slot_t   s3_check_slot,
    input  line_addr_t trk_check_line,
    output logic       trk_check_hit,
    output wb_slot_t   trk_check_slot
);

  typedef logic [WB_SLOTS-1:0] slot_vec_t;

  function automatic wb_slot_t encode_slot(input slot_vec_t onehot);
    encode_slot = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (onehot[i]) begin
        encode_slot |= wb_slot_t'(i);
      end
    end
  endfunction

  logic [LANES-1:0] join_valid_q;
  logic [LANES-1:0] take_q;
  wb_slot_t [LANES-1:0] join_slot_q;
  line_addr_t [LANES-1:0] join_line_q;
  slot_vec_t [DEP_PORTS-1:0] dep_match;
  logic [DEP_PORTS-1:0] dep_is_tail;

  // JOIN STAGE
  // Joins and takes from S3 are registered before they reach the table, as beats are. The read check
  // also compares against this register, so a slot that joined in S3 is seen from the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= '0;
    end else begin
      join_valid_q <= pipe_mem_wb_take_valid_s3 | pipe_mem_wb_join_valid_s3;
    end
  end

  // The S3 payloads are copied in every cycle, so no enable waits for the late valids.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      take_q[lane] <= pipe_mem_wb_take_valid_s3[lane];
      join_slot_q[lane] <= pipe_mem_wb_take_valid_s3[lane] ? offer_slot[lane] : pipe_mem_wb_join_s3[lane].slot;
      join_line_q[lane] <= pipe_mem_wb_take_valid_s3[lane] ? pipe_mem_wb_take_s3[lane].line :
          pipe_mem_wb_join_s3[lane].line;
    end
  end

  assign take_valid = join_valid_q & take_q;

  // The take names the offered slot, which is used directly.
  logic unused_take_slot;

  always_comb begin
    unused_take_slot = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      unused_take_slot ^= ^pipe_mem_wb_take_s3[lane].slot;
    end
  end

  // SAME-LINE WAITS
  // Up to three slots join in a cycle, the staged beat first. Each waits for the youngest joined write
  // of its line, which may be one joining ahead of it in the same cycle. A slot released this cycle is
  // left out, so no new dependency is recorded on it.
  assign dep_valid[0] = alloc_join;
  assign dep_slot[0]  = alloc_slot;
  assign dep_line[0]  = alloc_line;
  for (genvar lane = 0; lane < LANES; lane++) begin : g_port
    assign dep_valid[lane+1] = join_valid_q[lane];
    assign dep_slot[lane+1]  = join_slot_q[lane];
    assign dep_line[lane+1]  = join_line_q[lane];
  end

  always_comb begin
    for (int port = 0; port < DEP_PORTS; port++) begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        dep_match[port][i] = slot_tail[i] && !free_onehot[i] && (slot_line[i] == dep_line[port]);
      end
      dep_found[port] = (dep_match[port] != '0);
      dep_on[port] = encode_slot(dep_match[port]);
      for (int older = 0; older < port; older++) begin
        if (dep_valid[older] && (dep_line[older] == dep_line[port])) begin
          dep_found[port] = 1'b1;
          dep_on[port] = dep_slot[older];
        end
      end
    end
  end

  always_comb begin
    joined_onehot = '0;
    tail_onehot = '0;
    tail_clear = '0;
    for (int port = 0; port < DEP_PORTS; port++) begin
      dep_is_tail[port] = dep_valid[port];
      for (int younger = port + 1; younger < DEP_PORTS; younger++) begin
        if (dep_valid[younger] && (dep_line[younger] == dep_line[port])) begin
          dep_is_tail[port] = 1'b0;
        end
      end
      if (dep_valid[port]) begin
        joined_onehot[dep_slot[port]] = 1'b1;
        tail_clear |= dep_match[port];
      end
      if (dep_is_tail[port]) begin
        tail_onehot[dep_slot[port]] = 1'b1;
      end
    end
  end

  // READ CHECK
  // Each read source has its own compare, so the late S3 valid only selects between results. A slot in
  // the beat or join stage is the youngest write of its line.
  slot_vec_t s3_match;
  slot_vec_t trk_match;
  logic s3_stage_hit;
  logic trk_stage_hit;
  wb_slot_t s3_stage_slot;
  wb_slot_t trk_stage_slot;

  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      s3_match[i]  = slot_tail[i] && !free_onehot[i] && (slot_line[i] == s3_check_line);
      trk_match[i] = slot_tail[i] && !free_onehot[i] && (slot_line[i] == trk_check_line);
    end
  end

  always_comb begin
    s3_stage_hit   = 1'b0;
    trk_stage_hit  = 1'b0;
    s3_stage_slot  = '0;
    trk_stage_slot = '0;
    for (int port = 0; port < DEP_PORTS; port++) begin
      if (dep_valid[port] && (dep_line[port] == s3_check_line)) begin
        s3_stage_hit  = 1'b1;
        s3_stage_slot = dep_slot[port];
      end
      if (dep_valid[port] && (dep_line[port] == trk_check_line)) begin
        trk_stage_hit  = 1'b1;
        trk_stage_slot = dep_slot[port];
      end
    end
  end

  assign s3_check_hit   = s3_stage_hit || (s3_match != '0);
  assign s3_check_slot  = s3_stage_hit ? s3_stage_slot : encode_slot(s3_match);
  assign trk_check_hit  = trk_stage_hit || (trk_match != '0);
  assign trk_check_slot = trk_stage_hit ? trk_stage_slot : encode_slot(trk_match);

endmodule
