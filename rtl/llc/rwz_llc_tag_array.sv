// LLC tag and pLRU arrays of one sub-array.
module rwz_llc_tag_array
  import rwz_pkg::*;
(
    input  logic                             clk,
    input  logic                             rd_en,            // S1, tags and pLRU of one row
    input  row_idx_t                         rd_row,
    output llc_tag_codeword_t [LLC_WAYS-1:0] tag_rd_data,      // S2, old data on a same-row write
    output llc_plru_t                        plru_rd_data,     // S2, old data on a same-row write
    input  logic                             tag_wr_en,        // S4
    input  logic                             plru_wr_en,       // S4
    input  row_idx_t                         wr_row,
    input  llc_tag_codeword_t [LLC_WAYS-1:0] tag_wr_data,
    input  llc_way_vec_t                     tag_wr_way_mask,
    input  llc_plru_t                        plru_wr_data
);

  localparam int unsigned ROW_BITS = LLC_WAYS * LLC_TAG_CODEWORD_W;

  // TAGS
  logic [ROW_BITS-1:0] tag_bit_mask;

  for (genvar w = 0; w < LLC_WAYS; w++) begin : g_way
    assign tag_bit_mask[w*LLC_TAG_CODEWORD_W+:LLC_TAG_CODEWORD_W] = {
      LLC_TAG_CODEWORD_W{tag_wr_way_mask[w]}
    };
  end

  rwz_ram_1r1w #(
      .DEPTH(ROWS_PER_SUBARRAY),
      .WIDTH(ROW_BITS)
  ) u_tag_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_row),
      .rd_data(tag_rd_data),
      .wr_en  (tag_wr_en),
      .wr_addr(wr_row),
      .wr_data(tag_wr_data),
      .wr_mask(tag_bit_mask)
  );

  // PLRU
  // One set a word. The array stays under the macro threshold in every build, so it is built from flops
  // and needs no packing of sets into macro words.
  rwz_ram_1r1w #(
      .DEPTH(ROWS_PER_SUBARRAY),
      .WIDTH(LLC_PLRU_W)
  ) u_plru_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_row),
      .rd_data(plru_rd_data),
      .wr_en  (plru_wr_en),
      .wr_addr(wr_row),
      .wr_data(plru_wr_data),
      .wr_mask({LLC_PLRU_W{1'b1}})
  );

endmodule
