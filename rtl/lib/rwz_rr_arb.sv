// Round-robin arbiter.
module rwz_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,     // grant taken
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
  logic [N-1:0] masked_prefix;
  logic [N-1:0] plain_prefix;
  logic         masked_any;

  // Both prefixes are built in parallel. The one that picks the winner also gives the next pointer,
  // so no second prefix tree follows the grant.
  assign req_masked = req & mask_q;
  assign masked_prefix = prefix_or(req_masked);
  assign plain_prefix = prefix_or(req);
  assign masked_any = masked_prefix[N-1];
  assign grant_valid = plain_prefix[N-1];
  assign grant = masked_any ? (req_masked & ~(masked_prefix << 1)) : (req & ~(plain_prefix << 1));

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
      mask_q <= (masked_any ? masked_prefix : plain_prefix) << 1;
    end
  end

endmodule
