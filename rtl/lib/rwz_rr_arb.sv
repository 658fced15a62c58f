// Round-robin arbiter; the pointer moves past the winner when the grant is taken.
module rwz_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,     // the grant was taken this cycle
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;

  assign req_masked = req & mask_q;
  assign grant_masked = req_masked & ~(req_masked - 1'b1);
  assign grant_plain = req & ~(req - 1'b1);
  assign grant = (req_masked != '0) ? grant_masked : grant_plain;
  assign grant_valid = (req != '0);

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx = IDX_W'(i);
      end
    end
  end

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
