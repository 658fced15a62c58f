// One-port RAM wrapper.
module rwz_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,       // one access a cycle
    input  logic              wr,       // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data   // the cycle after a read, held until the next read
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned WIDE_MACRO_W = 256;
  localparam int unsigned NARROW_MACRO_W = 32;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
  localparam bit USE_WIDE = (WIDTH % WIDE_MACRO_W) == 0;

  if (USE_MACRO) begin : g_macro

    // MACRO TILING
    localparam int unsigned MACRO_WIDTH = USE_WIDE ? WIDE_MACRO_W : NARROW_MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [PAD_W-1:0] wr_data_pad;
    logic [ROWS-1:0][PAD_W-1:0] rd_data_row;
    logic [ROW_SEL_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] addr_macro;
    logic rd_done_q;
    logic [WIDTH-1:0] rd_data_macro;
    logic [WIDTH-1:0] rd_data_q;

    assign wr_data_pad = PAD_W'(wr_data);

    // arrays shallower than a macro use its lower words
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign addr_macro = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign addr_macro = MACRO_ADDR_W'(addr);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (USE_WIDE) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (en && (row == ROW_SEL_W'(r))),
              .we_in  (wr),
              .addr_in(addr_macro),
              .wd_in  (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_data_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (en && (row == ROW_SEL_W'(r))),
              .we_in  (wr),
              .addr_in(addr_macro),
              .wd_in  (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_data_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // READ ROW
    if (ROWS > 1) begin : g_row_select
      logic [ROW_SEL_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (en && !wr) begin
          rd_row_q <= row;
        end
      end

      assign rd_data_macro = rd_data_row[rd_row_q][WIDTH-1:0];
    end else begin : g_row_single
      assign rd_data_macro = rd_data_row[0][WIDTH-1:0];
    end

    // HOLD
    // A write may change the macro's output, so the word of the last read is kept here and given out
    // from the cycle after the read until the next read.
    always_ff @(posedge clk) begin
      rd_done_q <= en && !wr;
    end

    always_ff @(posedge clk) begin
      if (rd_done_q) begin
        rd_data_q <= rd_data_macro;
      end
    end

    assign rd_data = rd_done_q ? rd_data_macro : rd_data_q;

  end else begin : g_flops

    // every address of the port has a word, so no read passes the end of the array
    logic [WIDTH-1:0] mem_q[2**ADDR_W];

    always_ff @(posedge clk) begin
      if (en && wr) begin
        mem_q[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !wr) begin
        rd_data <= mem_q[addr];
      end
    end

  end

endmodule
