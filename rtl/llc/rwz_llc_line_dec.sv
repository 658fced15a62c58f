// SECDED check and correction of one LLC line, word by word.
module rwz_llc_line_dec
  import rwz_pkg::*;
(
    input logic [LINE_W-1:0] data_in,
    input llc_check_t check_in,
    output logic [LINE_W-1:0] data_out,  // corrected
    output llc_check_t check_out,
    output llc_word_vec_t corrected,
    output llc_word_vec_t uncorrectable,
    output logic [LLC_WORDS-1:0][LLC_WORD_ECC_W-1:0] syndrome  // parity above the Hamming bits
);

  localparam int unsigned WORD_CODEWORD_W = LLC_WORD_W + LLC_WORD_ECC_W;

  for (genvar word = 0; word < LLC_WORDS; word++) begin : g_word
    logic [WORD_CODEWORD_W-1:0] codeword_in;
    logic [WORD_CODEWORD_W-1:0] codeword_out;

    assign codeword_in = {
      check_in[word*LLC_WORD_ECC_W+:LLC_WORD_ECC_W], data_in[word*LLC_WORD_W+:LLC_WORD_W]
    };

    rwz_secded_dec #(
        .DATA_W   (LLC_WORD_W),
        .HAMMING_W(LLC_WORD_HAMMING_W)
    ) u_dec (
        .codeword_in  (codeword_in),
        .codeword_out (codeword_out),
        .corrected    (corrected[word]),
        .uncorrectable(uncorrectable[word]),
        .syndrome     (syndrome[word])
    );

    assign data_out[word*LLC_WORD_W+:LLC_WORD_W] = codeword_out[LLC_WORD_W-1:0];
    assign check_out[word*LLC_WORD_ECC_W+:LLC_WORD_ECC_W] = codeword_out[LLC_WORD_W+:LLC_WORD_ECC_W];
  end

endmodule
