// Proof properties of the entry places of the LLC data unit, each a clocked assertion of one expression.
module rwz_llc_data_prop
  import rwz_pkg::*;
#(
    parameter int unsigned HOLD_PORTS = 3,
    parameter int unsigned PUSH_PORTS = LLC_POOL_OP_MAX + 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic           [HOLD_PORTS-1:0]               pipe_llc_hold_valid_s3,
    input llc_data_hold_t [HOLD_PORTS-1:0]               pipe_llc_hold_s3,
    input logic           [ SUBARRAYS-1:0][PUSH_PORTS-1:0] push_valid,
    input llc_queue_op_t  [ SUBARRAYS-1:0][PUSH_PORTS-1:0] push
);

  localparam tag_t MARK_A = tag_t'(1);
  localparam int unsigned FIRST_LATER_PORT = LLC_POOL_OP_MAX;  // the join, then the fill

  // PLACE OF THE MARKED HOLD
  logic hold_a_seen_q;
  llc_data_hold_t hold_a_place_q;
  logic later_a_seen_q;
  logic hold_a;
  llc_data_hold_t hold_a_place;

  always_comb begin
    hold_a = 1'b0;
    hold_a_place = '0;
    for (int port = 0; port < HOLD_PORTS; port++) begin
      if (pipe_llc_hold_valid_s3[port] && (pipe_llc_hold_s3[port].tag == MARK_A)) begin
        hold_a = 1'b1;
        hold_a_place = pipe_llc_hold_s3[port];
      end
    end
  end

  logic later_a;  // the marked op joins a queue
  logic later_a_at_place;

  always_comb begin
    later_a = 1'b0;
    later_a_at_place = 1'b0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      for (int port = FIRST_LATER_PORT; port < PUSH_PORTS; port++) begin
        if (push_valid[sub][port] && (push[sub][port].op.tag == MARK_A)) begin
          later_a = 1'b1;
          later_a_at_place = (hold_a_place_q.set[0] == 1'(sub))
              && (push[sub][port].op.line == {hold_a_place_q.set[SET_W-1:1], hold_a_place_q.way})
              && (push[sub][port].op.entry == hold_a_place_q.entry);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_a_seen_q  <= 1'b0;
      later_a_seen_q <= 1'b0;
    end else begin
      if (hold_a) begin
        hold_a_seen_q <= 1'b1;
        hold_a_place_q <= hold_a_place;
      end
      if (later_a) begin
        later_a_seen_q <= 1'b1;
      end
    end
  end

  // PLACES
  // The later op of an entry goes to the set and way that its lookup placed in S3, and a place gives one
  // op at most.
  p_later_at_place :
  assert property (@(posedge clk) !rst_n || !later_a || (hold_a_seen_q && later_a_at_place));
  p_later_once :
  assert property (@(posedge clk) !rst_n || !(later_a && later_a_seen_q));

  // COVER
  c_later_join :
  cover property (@(posedge clk) rst_n && push_valid[0][FIRST_LATER_PORT]
      && (push[0][FIRST_LATER_PORT].op.tag == MARK_A));
  c_later_fill :
  cover property (@(posedge clk) rst_n && push_valid[0][FIRST_LATER_PORT+1]
      && (push[0][FIRST_LATER_PORT+1].op.tag == MARK_A));

endmodule
