// SECDED check bits of one data word.
module rwz_secded_enc #(
    parameter  int unsigned DATA_W    = 41,
    parameter  int unsigned HAMMING_W = 6,
    localparam int unsigned CHECK_W   = HAMMING_W + 1
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  // Data bit i sits at the i-th Hamming position that is not a power of two, starting at 3.
  function automatic logic [DATA_W-1:0] cover_mask(int unsigned hamming_bit);
    logic [DATA_W-1:0] mask;
    int unsigned index;
    mask  = '0;
    index = 0;
    for (int unsigned position = 3; position < (1 << HAMMING_W); position++) begin
      if (((position & (position - 1)) != 0) && (index < DATA_W)) begin
        mask[index] = ((position >> hamming_bit) & 1) != 0;
        index++;
      end
    end
    return mask;
  endfunction

  // PARAMETER CHECK
  if (DATA_W > (1 << HAMMING_W) - HAMMING_W - 1) begin : g_too_few_check_bits
    $error(
        "rwz_secded_enc: %0d Hamming bits cover at most %0d data bits, not %0d",
        HAMMING_W,
        (1 << HAMMING_W) - HAMMING_W - 1,
        DATA_W
    );
  end

  logic [HAMMING_W-1:0] hamming;

  for (genvar hamming_bit = 0; hamming_bit < HAMMING_W; hamming_bit++) begin : g_hamming
    localparam logic [DATA_W-1:0] COVER = cover_mask(hamming_bit);
    assign hamming[hamming_bit] = ^(data & COVER);
  end

  assign check = {^{data, hamming}, hamming};

endmodule
