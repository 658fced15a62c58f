// pLRU array of one bank: per sub-array, several sets share one word under the write mask.
module rwz_sf_plru_array
  import rwz_pkg::*;
(
    input  logic                     clk,
    input  logic     [SUBARRAYS-1:0] rd_en,
    input  row_idx_t [SUBARRAYS-1:0] rd_row,
    output plru_t    [SUBARRAYS-1:0] rd_plru,
    input  logic     [SUBARRAYS-1:0] wr_en,
    input  row_idx_t [SUBARRAYS-1:0] wr_row,
    input  plru_t    [SUBARRAYS-1:0] wr_plru
);

  localparam int unsigned SETS_PER_WORD = (ROWS_PER_SUBARRAY >= 4) ? 4 : ROWS_PER_SUBARRAY;
  localparam int unsigned SLOT_W = $clog2(SETS_PER_WORD);
  localparam int unsigned WORDS = ROWS_PER_SUBARRAY / SETS_PER_WORD;
  localparam int unsigned WORD_BITS = SETS_PER_WORD * PLRU_W;
  localparam int unsigned WORD_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    logic [SLOT_W-1:0] rd_slot;
    logic [SLOT_W-1:0] rd_slot_q;
    logic [SLOT_W-1:0] wr_slot;
    logic [WORD_ADDR_W-1:0] rd_word;
    logic [WORD_ADDR_W-1:0] wr_word;
    logic [SETS_PER_WORD-1:0][PLRU_W-1:0] rd_data;
    logic [SETS_PER_WORD-1:0][PLRU_W-1:0] wr_data;
    logic [SETS_PER_WORD-1:0][PLRU_W-1:0] wr_mask;

    assign rd_slot = rd_row[sub][SLOT_W-1:0];
    assign wr_slot = wr_row[sub][SLOT_W-1:0];

    if (WORDS > 1) begin : g_words
      assign rd_word = rd_row[sub][ROW_W-1:SLOT_W];
      assign wr_word = wr_row[sub][ROW_W-1:SLOT_W];
    end else begin : g_one_word
      assign rd_word = '0;
      assign wr_word = '0;
    end

    // WRITE ONE SLOT
    always_comb begin
      for (int slot = 0; slot < SETS_PER_WORD; slot++) begin
        wr_data[slot] = wr_plru[sub];
        wr_mask[slot] = {PLRU_W{wr_slot == SLOT_W'(slot)}};
      end
    end

    rwz_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en[sub]),
        .rd_addr(rd_word),
        .rd_data(rd_data),
        .wr_en  (wr_en[sub]),
        .wr_addr(wr_word),
        .wr_data(wr_data),
        .wr_mask(wr_mask)
    );

    // READ SLOT SELECT
    always_ff @(posedge clk) begin
      if (rd_en[sub]) begin
        rd_slot_q <= rd_slot;
      end
    end

    assign rd_plru[sub] = rd_data[rd_slot_q];
  end

endmodule
