// Tag array of one bank.
module rwz_sf_tag_array
  import rwz_pkg::*;
(
    input  logic                                       clk,
    input  logic         [SUBARRAYS-1:0]               rd_en,
    input  row_idx_t     [SUBARRAYS-1:0]               rd_row,
    output sf_codeword_t [SUBARRAYS-1:0][NUM_WAYS-1:0] rd_data,
    input  logic         [SUBARRAYS-1:0]               wr_en,
    input  row_idx_t     [SUBARRAYS-1:0]               wr_row,
    input  sf_codeword_t [SUBARRAYS-1:0][NUM_WAYS-1:0] wr_data,
    input  way_vec_t     [SUBARRAYS-1:0]               wr_way_mask
);

  localparam int unsigned ROW_BITS = NUM_WAYS * SF_CODEWORD_W;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    logic [ROW_BITS-1:0] bit_mask;

    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign bit_mask[w*SF_CODEWORD_W+:SF_CODEWORD_W] = {SF_CODEWORD_W{wr_way_mask[sub][w]}};
    end

    rwz_ram_1r1w #(
        .DEPTH(ROWS_PER_SUBARRAY),
        .WIDTH(ROW_BITS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en[sub]),
        .rd_addr(rd_row[sub]),
        .rd_data(rd_data[sub]),
        .wr_en  (wr_en[sub]),
        .wr_addr(wr_row[sub]),
        .wr_data(wr_data[sub]),
        .wr_mask(bit_mask)
    );
  end

endmodule
