// Beat walker of one AXI burst.
module rwz_byp_split
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BURST
    input logic load,  // starts a burst, its first beat is current next cycle
    input logic [AXI_ADDR_W-1:0] load_addr,
    input logic [AXI_LEN_W-1:0] load_len,
    input logic [AXI_SIZE_W-1:0] load_size,
    input logic [AXI_BURST_W-1:0] load_burst,
    input logic step,  // the current beat is taken

    // CURRENT BEAT
    output logic active,
    output logic [AXI_ADDR_W-1:0] beat_addr,
    output logic beat_first,  // first beat of its piece
    output logic beat_last,  // last beat of the burst
    output logic piece_end,  // piece ends with this beat
    output logic [AXI_STRB_W-1:0] beat_lanes  // byte lanes of the beat
);

  localparam int unsigned OFFSET_W = PAGE_LSB;  // bursts stay inside one 4 KiB page
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);

  typedef logic [OFFSET_W-1:0] offset_t;

  logic active_q;
  logic first_q;
  page_t page_q;
  offset_t offset_q;
  offset_t size_bytes_q;
  offset_t wrap_mask_q;
  logic [AXI_BURST_W-1:0] burst_q;
  logic [AXI_LEN_W-1:0] left_q;
  offset_t aligned;
  offset_t incr_next;
  offset_t next_offset;
  offset_t load_size_bytes;

  // NEXT BEAT
  assign aligned   = offset_q & ~(size_bytes_q - offset_t'(1));
  assign incr_next = aligned + size_bytes_q;

  always_comb begin
    unique case (burst_q)
      AXI_BURST_INCR: next_offset = incr_next;
      AXI_BURST_WRAP: next_offset = (offset_q & ~wrap_mask_q) | (incr_next & wrap_mask_q);
      default: next_offset = offset_q;
    endcase
  end

  assign load_size_bytes = offset_t'(1) << load_size;

  // WRAP lengths are 2, 4, 8 or 16 beats, so the container is the size shifted by the ones of the length.
  logic [2:0] wrap_shift;

  assign wrap_shift = 3'(load_len[0]) + 3'(load_len[1]) + 3'(load_len[2]) + 3'(load_len[3]);

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
      first_q  <= 1'b1;
    end else if (step) begin
      active_q <= !beat_last;
      first_q  <= piece_end;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      page_q <= load_addr[AXI_ADDR_W-1:PAGE_LSB];
      offset_q <= load_addr[OFFSET_W-1:0];
      size_bytes_q <= load_size_bytes;
      wrap_mask_q <= (load_size_bytes << wrap_shift) - offset_t'(1);
      burst_q <= load_burst;
      left_q <= load_len;
    end else if (step) begin
      offset_q <= next_offset;
      left_q   <= left_q - 8'd1;
    end
  end

  // CURRENT BEAT
  assign active = active_q;
  assign beat_addr = {page_q, offset_q};
  assign beat_first = first_q;
  assign beat_last = (left_q == 8'd0);
  assign piece_end = beat_last ||
      (next_offset[OFFSET_W-1:LINE_OFFSET_W] != offset_q[OFFSET_W-1:LINE_OFFSET_W]);

  // byte lanes
  logic [AXI_STRB_W-1:0] lanes_from;
  logic [AXI_STRB_W-1:0] lanes_to;
  logic [LANE_W:0] lane_end;

  assign lane_end   = {1'b0, aligned[LANE_W-1:0]} + (LANE_W + 1)'(size_bytes_q);
  assign lanes_from = '1 << offset_q[LANE_W-1:0];
  assign lanes_to   = (lane_end[LANE_W]) ? '1 : ~('1 << lane_end[LANE_W-1:0]);
  assign beat_lanes = lanes_from & lanes_to;

endmodule
