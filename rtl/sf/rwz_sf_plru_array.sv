// pLRU array of one bank.
module rwz_sf_plru_array
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
(
    input logic clk,
    input logic [SUBARRAYS-1:0] rd_en,
    // rows pick the word only, and a one-word array (formal build) reads none of their bits
    /* verilator lint_off UNUSEDSIGNAL */
    input row_idx_t [SUBARRAYS-1:0] rd_row,
    input row_idx_t [SUBARRAYS-1:0] wr_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output plru_word_t [SUBARRAYS-1:0] rd_word,  // the reader picks its set
    input logic [SUBARRAYS-1:0] wr_en,
    input logic [SUBARRAYS-1:0][PLRU_SETS_PER_WORD-1:0] wr_slots,  // one-hot, from flops
    input plru_t [SUBARRAYS-1:0] wr_plru
);

  localparam int unsigned SETS_PER_WORD = PLRU_SETS_PER_WORD;
  localparam int unsigned SLOT_W = PLRU_SLOT_W;
  localparam int unsigned WORDS = ROWS_PER_SUBARRAY / SETS_PER_WORD;
  localparam int unsigned WORD_BITS = SETS_PER_WORD * PLRU_W;
  localparam int unsigned WORD_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    logic [WORD_ADDR_W-1:0] rd_addr;
    logic [WORD_ADDR_W-1:0] wr_addr;
    logic [SETS_PER_WORD-1:0][PLRU_W-1:0] wr_data;
    logic [SETS_PER_WORD-1:0][PLRU_W-1:0] wr_mask;

    if (WORDS > 1) begin : g_words
      assign rd_addr = rd_row[sub][ROW_W-1:SLOT_W];
      assign wr_addr = wr_row[sub][ROW_W-1:SLOT_W];
    end else begin : g_one_word
      assign rd_addr = '0;
      assign wr_addr = '0;
    end

    // WRITE ONE SLOT
    always_comb begin
      for (int slot = 0; slot < SETS_PER_WORD; slot++) begin
        wr_data[slot] = wr_plru[sub];
        wr_mask[slot] = {PLRU_W{wr_slots[sub][slot]}};
      end
    end

    rwz_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en[sub]),
        .rd_addr(rd_addr),
        .rd_data(rd_word[sub]),
        .wr_en  (wr_en[sub]),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask)
    );
  end

endmodule
