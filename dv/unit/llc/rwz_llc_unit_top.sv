// LLC codecs, RAM wrappers, tag array and way choice joined for the unit testbench.
module rwz_llc_unit_top
  import rwz_pkg::*;
#(
    parameter int unsigned FILTER_DATA_W    = 41,
    parameter int unsigned FILTER_HAMMING_W = 6,
    parameter int unsigned FLOP_DEPTH       = 16,
    parameter int unsigned FLOP_WIDTH       = 40,
    parameter int unsigned PAD_DEPTH        = 300,
    parameter int unsigned PAD_WIDTH        = 100
) (
    input logic clk,

    // DATA WORD CODEC
    input  logic [               LLC_WORD_W-1:0] word_enc_data,
    output logic [           LLC_WORD_ECC_W-1:0] word_enc_check,
    input  logic [LLC_WORD_W+LLC_WORD_ECC_W-1:0] word_dec_in,
    output logic [LLC_WORD_W+LLC_WORD_ECC_W-1:0] word_dec_out,
    output logic                                 word_dec_corrected,
    output logic                                 word_dec_uncorrectable,
    output logic [           LLC_WORD_ECC_W-1:0] word_dec_syndrome,

    // TAG CODEC
    input  logic              [  LLC_ENTRY_W-1:0] tag_enc_data,
    output logic              [LLC_TAG_ECC_W-1:0] tag_enc_check,
    input  llc_tag_codeword_t                     tag_dec_in,
    output llc_tag_codeword_t                     tag_dec_out,
    output logic                                  tag_dec_corrected,
    output logic                                  tag_dec_uncorrectable,
    output logic              [LLC_TAG_ECC_W-1:0] tag_dec_syndrome,

    // FILTER ENTRY CODEC
    input logic [FILTER_DATA_W-1:0] filter_enc_data,
    output logic [FILTER_HAMMING_W:0] filter_enc_check,
    input logic [FILTER_DATA_W+FILTER_HAMMING_W:0] filter_dec_in,
    output logic [FILTER_DATA_W+FILTER_HAMMING_W:0] filter_dec_out,
    output logic filter_dec_corrected,
    output logic filter_dec_uncorrectable,
    output logic [FILTER_HAMMING_W:0] filter_dec_syndrome,

    // FLOP RAM
    input  logic                          flop_en,
    input  logic                          flop_wr,
    input  logic [$clog2(FLOP_DEPTH)-1:0] flop_addr,
    input  logic [        FLOP_WIDTH-1:0] flop_wr_data,
    output logic [        FLOP_WIDTH-1:0] flop_rd_data,

    // PADDED MACRO RAM
    input  logic                         pad_en,
    input  logic                         pad_wr,
    input  logic [$clog2(PAD_DEPTH)-1:0] pad_addr,
    input  logic [        PAD_WIDTH-1:0] pad_wr_data,
    output logic [        PAD_WIDTH-1:0] pad_rd_data,

    // DATA SUB-ARRAY RAMS
    input  logic                       data_en,
    input  logic                       data_wr,
    input  llc_line_idx_t              data_addr,
    input  logic          [LINE_W-1:0] data_wr_data,
    output logic          [LINE_W-1:0] data_rd_data,
    input  logic                       check_en,
    input  logic                       check_wr,
    input  llc_line_idx_t              check_addr,
    input  llc_check_t                 check_wr_data,
    output llc_check_t                 check_rd_data,

    // TAG ARRAY
    input  logic                             array_rd_en,
    input  row_idx_t                         array_rd_row,
    output llc_tag_codeword_t [LLC_WAYS-1:0] array_tag_rd_data,
    output llc_plru_t                        array_plru_rd_data,
    input  logic                             array_tag_wr_en,
    input  logic                             array_plru_wr_en,
    input  row_idx_t                         array_wr_row,
    input  llc_tag_codeword_t [LLC_WAYS-1:0] array_tag_wr_data,
    input  llc_way_vec_t                     array_tag_wr_way_mask,
    input  llc_plru_t                        array_plru_wr_data,

    // WAY CHOICE AND PLRU UPDATE
    input  llc_way_vec_t way_valid,
    input  llc_way_vec_t way_pinned,
    input  llc_plru_t    plru,
    output logic         alloc_ok,
    output llc_way_idx_t alloc_way,
    output llc_way_vec_t alloc_hot,
    output logic         victim_valid,
    input  llc_way_idx_t touch_way,
    output llc_plru_t    touch_plru_next
);

  // CODECS
  rwz_secded_enc #(
      .DATA_W   (LLC_WORD_W),
      .HAMMING_W(LLC_WORD_HAMMING_W)
  ) u_word_enc (
      .data (word_enc_data),
      .check(word_enc_check)
  );

  rwz_secded_dec #(
      .DATA_W   (LLC_WORD_W),
      .HAMMING_W(LLC_WORD_HAMMING_W)
  ) u_word_dec (
      .codeword_in  (word_dec_in),
      .codeword_out (word_dec_out),
      .corrected    (word_dec_corrected),
      .uncorrectable(word_dec_uncorrectable),
      .syndrome     (word_dec_syndrome)
  );

  rwz_secded_enc #(
      .DATA_W   (LLC_ENTRY_W),
      .HAMMING_W(LLC_TAG_HAMMING_W)
  ) u_tag_enc (
      .data (tag_enc_data),
      .check(tag_enc_check)
  );

  rwz_secded_dec #(
      .DATA_W   (LLC_ENTRY_W),
      .HAMMING_W(LLC_TAG_HAMMING_W)
  ) u_tag_dec (
      .codeword_in  (tag_dec_in),
      .codeword_out (tag_dec_out),
      .corrected    (tag_dec_corrected),
      .uncorrectable(tag_dec_uncorrectable),
      .syndrome     (tag_dec_syndrome)
  );

  rwz_secded_enc #(
      .DATA_W   (FILTER_DATA_W),
      .HAMMING_W(FILTER_HAMMING_W)
  ) u_filter_enc (
      .data (filter_enc_data),
      .check(filter_enc_check)
  );

  rwz_secded_dec #(
      .DATA_W   (FILTER_DATA_W),
      .HAMMING_W(FILTER_HAMMING_W)
  ) u_filter_dec (
      .codeword_in  (filter_dec_in),
      .codeword_out (filter_dec_out),
      .corrected    (filter_dec_corrected),
      .uncorrectable(filter_dec_uncorrectable),
      .syndrome     (filter_dec_syndrome)
  );

  // RAM WRAPPERS
  rwz_ram_1p #(
      .DEPTH(FLOP_DEPTH),
      .WIDTH(FLOP_WIDTH)
  ) u_flop_ram (
      .clk    (clk),
      .en     (flop_en),
      .wr     (flop_wr),
      .addr   (flop_addr),
      .wr_data(flop_wr_data),
      .rd_data(flop_rd_data)
  );

  rwz_ram_1p #(
      .DEPTH(PAD_DEPTH),
      .WIDTH(PAD_WIDTH)
  ) u_pad_ram (
      .clk    (clk),
      .en     (pad_en),
      .wr     (pad_wr),
      .addr   (pad_addr),
      .wr_data(pad_wr_data),
      .rd_data(pad_rd_data)
  );

  rwz_ram_1p #(
      .DEPTH(LLC_LINES_PER_SUBARRAY),
      .WIDTH(LINE_W)
  ) u_data_ram (
      .clk    (clk),
      .en     (data_en),
      .wr     (data_wr),
      .addr   (data_addr),
      .wr_data(data_wr_data),
      .rd_data(data_rd_data)
  );

  rwz_ram_1p #(
      .DEPTH(LLC_LINES_PER_SUBARRAY),
      .WIDTH(LLC_CHECK_W)
  ) u_check_ram (
      .clk    (clk),
      .en     (check_en),
      .wr     (check_wr),
      .addr   (check_addr),
      .wr_data(check_wr_data),
      .rd_data(check_rd_data)
  );

  // TAG ARRAY
  rwz_llc_tag_array u_tag_array (
      .clk            (clk),
      .rd_en          (array_rd_en),
      .rd_row         (array_rd_row),
      .tag_rd_data    (array_tag_rd_data),
      .plru_rd_data   (array_plru_rd_data),
      .tag_wr_en      (array_tag_wr_en),
      .plru_wr_en     (array_plru_wr_en),
      .wr_row         (array_wr_row),
      .tag_wr_data    (array_tag_wr_data),
      .tag_wr_way_mask(array_tag_wr_way_mask),
      .plru_wr_data   (array_plru_wr_data)
  );

  // WAY CHOICE AND PLRU UPDATE
  rwz_llc_replace u_replace (
      .way_valid   (way_valid),
      .way_pinned  (way_pinned),
      .plru        (plru),
      .alloc_ok    (alloc_ok),
      .alloc_way   (alloc_way),
      .alloc_hot   (alloc_hot),
      .victim_valid(victim_valid)
  );

  rwz_llc_plru_touch u_touch (
      .plru     (plru),
      .way      (touch_way),
      .plru_next(touch_plru_next)
  );

endmodule
