// SECDED check and single-bit correction of one codeword.
module rwz_secded_dec #(
    parameter  int unsigned DATA_W     = 41,
    parameter  int unsigned HAMMING_W  = 6,
    localparam int unsigned CHECK_W    = HAMMING_W + 1,
    localparam int unsigned CODEWORD_W = DATA_W + CHECK_W
) (
    input  logic [CODEWORD_W-1:0] codeword_in,
    output logic [CODEWORD_W-1:0] codeword_out,   // corrected data and check bits
    output logic                  corrected,
    output logic                  uncorrectable,
    output logic [   CHECK_W-1:0] syndrome        // parity above the syndrome
);

  function automatic logic [HAMMING_W-1:0] data_position(int unsigned data_bit);
    logic [HAMMING_W-1:0] found;
    int unsigned index;
    found = '0;
    index = 0;
    for (int unsigned position = 3; position < (1 << HAMMING_W); position++) begin
      if ((position & (position - 1)) != 0) begin
        if (index == data_bit) begin
          found = HAMMING_W'(position);
        end
        index++;
      end
    end
    return found;
  endfunction

  logic [    DATA_W-1:0] data;
  logic [ HAMMING_W-1:0] hamming_stored;
  logic [   CHECK_W-1:0] check_calc;
  logic [ HAMMING_W-1:0] hamming_syndrome;
  logic                  parity_error;
  logic [CODEWORD_W-1:0] flip;

  assign data           = codeword_in[DATA_W-1:0];
  assign hamming_stored = codeword_in[DATA_W+:HAMMING_W];

  rwz_secded_enc #(
      .DATA_W   (DATA_W),
      .HAMMING_W(HAMMING_W)
  ) u_enc (
      .data (data),
      .check(check_calc)
  );

  assign hamming_syndrome = hamming_stored ^ check_calc[HAMMING_W-1:0];
  // overall parity from the recomputed check bits, so only the Hamming syndrome is added
  assign parity_error     = codeword_in[CODEWORD_W-1] ^ check_calc[HAMMING_W] ^ (^hamming_syndrome);

  // FLIP VECTOR
  for (genvar data_bit = 0; data_bit < DATA_W; data_bit++) begin : g_flip_data
    localparam logic [HAMMING_W-1:0] POSITION = data_position(data_bit);
    assign flip[data_bit] = parity_error && (hamming_syndrome == POSITION);
  end

  for (genvar hamming_bit = 0; hamming_bit < HAMMING_W; hamming_bit++) begin : g_flip_check
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(1 << hamming_bit);
    assign flip[DATA_W+hamming_bit] = parity_error && (hamming_syndrome == POSITION);
  end

  assign flip[CODEWORD_W-1] = parity_error && (hamming_syndrome == '0);

  // RESULT
  assign codeword_out       = codeword_in ^ flip;
  assign corrected          = |flip;
  assign uncorrectable      = (parity_error || (hamming_syndrome != '0)) && !(|flip);
  assign syndrome           = {parity_error, hamming_syndrome};

endmodule
