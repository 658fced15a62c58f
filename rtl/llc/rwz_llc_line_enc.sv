// SECDED check bits of one LLC line, word by word.
module rwz_llc_line_enc
  import rwz_pkg::*;
(
    input  logic          [LINE_W-1:0] data,
    input  llc_word_vec_t              poison,  // words written uncorrectable
    output llc_check_t                 check
);

  // Two Hamming bits flipped with the parity left alone give a nonzero syndrome with even parity, which
  // the decoder reports as uncorrectable whatever the data.
  localparam logic [LLC_WORD_ECC_W-1:0] POISON_FLIP = LLC_WORD_ECC_W'(2'b11);

  for (genvar word = 0; word < LLC_WORDS; word++) begin : g_word
    logic [LLC_WORD_ECC_W-1:0] word_check;

    rwz_secded_enc #(
        .DATA_W   (LLC_WORD_W),
        .HAMMING_W(LLC_WORD_HAMMING_W)
    ) u_enc (
        .data (data[word*LLC_WORD_W+:LLC_WORD_W]),
        .check(word_check)
    );

    assign check[word*LLC_WORD_ECC_W+:LLC_WORD_ECC_W] = word_check ^ (poison[word] ? POISON_FLIP : '0);
  end

endmodule
