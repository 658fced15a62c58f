// One-read one-write RAM wrapper.
module rwz_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,  // the cycle after rd_en, old data on a same-address write
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;

  if (USE_MACRO) begin : g_macro

    // MACRO TILING
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] wr_mask_pad;
    logic [ROWS-1:0][PAD_W-1:0] rd_data_row;
    logic [ROW_SEL_W-1:0] rd_row;
    logic [ROW_SEL_W-1:0] wr_row;
    logic [MACRO_ADDR_W-1:0] rd_addr_macro;
    logic [MACRO_ADDR_W-1:0] wr_addr_macro;

    assign wr_data_pad = PAD_W'(wr_data);
    assign wr_mask_pad = PAD_W'(wr_mask);

    // arrays shallower than a macro use its lower words
    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_addr_macro = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_addr_macro = wr_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
      assign rd_addr_macro = MACRO_ADDR_W'(rd_addr);
      assign wr_addr_macro = MACRO_ADDR_W'(wr_addr);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_SEL_W'(row))),
            .raddr_in (rd_addr_macro),
            .rdata_out(rd_data_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_SEL_W'(row))),
            .waddr_in (wr_addr_macro),
            .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // read row select follows the macro output register
    if (ROWS > 1) begin : g_row_select
      logic [ROW_SEL_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];
    end else begin : g_row_single
      assign rd_data = rd_data_row[0][WIDTH-1:0];
    end

  end else begin : g_flops

    // every address of the port has a word, so no read passes the end of the array
    logic [WIDTH-1:0] mem_q[2**ADDR_W];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= (mem_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end

endmodule
