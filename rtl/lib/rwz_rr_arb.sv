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

  // Bit i is the OR of bits 0 to i. Built as a prefix tree so that wide arbiters stay log depth.
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] req_chosen;
  logic [N-1:0] chosen_prefix;

  // The prefix of the chosen vector gives both the winner and the next pointer.
  assign req_masked = req & mask_q;
  assign req_chosen = (req_masked != '0) ? req_masked : req;
  assign chosen_prefix = prefix_or(req_chosen);
  assign grant = req_chosen & ~(chosen_prefix << 1);
  assign grant_valid = (req != '0);

  // one-hot encode
  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      grant_idx = grant_idx | (IDX_W'(i) & {IDX_W{grant[i]}});
    end
  end

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= chosen_prefix << 1;
    end
  end

endmodule
