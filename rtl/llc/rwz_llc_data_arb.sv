// Two-way arbiter of one LLC data port that keeps its choice until the transfer is taken.
module rwz_llc_data_arb (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] req,
    input  logic       ready,
    output logic [1:0] grant,
    output logic       sel,    // requester shown on the port
    output logic       valid
);

  logic sel_q;
  logic prio_q;
  logic locked_q;  // shown and refused last cycle

  always_comb begin
    if (locked_q) begin
      sel = sel_q;
    end else if (req[prio_q]) begin
      sel = prio_q;
    end else begin
      sel = !prio_q;
    end
  end

  assign valid = req[sel];
  assign grant = {valid && ready && sel, valid && ready && !sel};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q    <= 1'b0;
      prio_q   <= 1'b0;
      locked_q <= 1'b0;
    end else begin
      sel_q    <= sel;
      locked_q <= valid && !ready;
      if (valid && ready) begin
        prio_q <= !sel;
      end
    end
  end

endmodule
