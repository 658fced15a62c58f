// RelComp queue of one core and bank.
module rwz_rsp_relcomp_queue
  import rwz_pkg::*;
#(
    parameter  int unsigned DEPTH = CORE_MAX_RELS,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic    [      1:0] push,
    input  rel_id_t [      1:0] push_id,
    input  logic                pop,
    output logic                pending,
    output rel_id_t             head_id,
    output logic    [CNT_W-1:0] count,
    output logic    [CNT_W-1:0] count_next
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  rel_id_t [DEPTH-1:0] id_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] push_count;
  logic [PTR_W-1:0] second_ptr;

  assign pending = (count_q != '0);
  assign count = count_q;
  assign head_id = id_q[rd_ptr_q];
  assign push_count = CNT_W'(push[0]) + CNT_W'(push[1]);
  assign count_next = count_q + push_count - CNT_W'(pop);

  // the second push lands behind the first when both lanes push
  assign second_ptr = wr_ptr_q + PTR_W'(push[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(push_count);
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push[0]) begin
      id_q[wr_ptr_q] <= push_id[0];
    end
    if (push[1]) begin
      id_q[second_ptr] <= push_id[1];
    end
  end

endmodule
