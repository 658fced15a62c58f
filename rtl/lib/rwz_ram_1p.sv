// One-port RAM wrapper.
module rwz_ram_1p #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 256,
    parameter  int unsigned READ_LATENCY = 1,                               // 1, or 2 with registered inputs
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,       // one access a cycle
    input  logic              wr,       // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data   // READ_LATENCY cycles after a read, held until the next read
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned WIDE_MACRO_W = 256;
  localparam int unsigned NARROW_MACRO_W = 32;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
  localparam bit USE_WIDE = (WIDTH % WIDE_MACRO_W) == 0;
  localparam bit INPUT_REG = READ_LATENCY > 1;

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

    // MACRO PINS
    logic [ROWS-1:0] ce_row;
    logic [ROWS-1:0] we_row;
    logic [ROWS-1:0][MACRO_ADDR_W-1:0] addr_row;
    logic [PAD_W-1:0] wd_macro;
    logic rd_macro;  // a read reaches the macros this cycle
    logic [ROW_SEL_W-1:0] rd_row_macro;

    assign wr_data_pad = PAD_W'(wr_data);

    // arrays shallower than a macro use its lower words
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign addr_macro = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign addr_macro = MACRO_ADDR_W'(addr);
    end

    if (INPUT_REG) begin : g_input_reg
      // INPUT REGISTERS
      // Every macro row has its own enable, write and address flops, so that no net drives the pins of
      // every macro. The wrapper has no reset, so these flops follow en, which is low in reset, from the
      // first clock edge of reset on.
      logic [ROWS-1:0] ce_row_q;
      logic [ROWS-1:0] we_row_q;
      logic [ROWS-1:0][MACRO_ADDR_W-1:0] addr_row_q;
      logic [PAD_W-1:0] wd_q;
      logic rd_q;
      logic [ROW_SEL_W-1:0] rd_row_in_q;

      for (genvar r = 0; r < ROWS; r++) begin : g_row_reg
        logic row_hit;

        assign row_hit = en && (row == ROW_SEL_W'(r));

        always_ff @(posedge clk) begin
          ce_row_q[r] <= row_hit;
        end

        always_ff @(posedge clk) begin
          if (row_hit) begin
            we_row_q[r]   <= wr;
            addr_row_q[r] <= addr_macro;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (en && wr) begin
          wd_q <= wr_data_pad;
        end
      end

      always_ff @(posedge clk) begin
        rd_q <= en && !wr;
      end

      always_ff @(posedge clk) begin
        if (en && !wr) begin
          rd_row_in_q <= row;
        end
      end

      assign ce_row = ce_row_q;
      assign we_row = we_row_q;
      assign addr_row = addr_row_q;
      assign wd_macro = wd_q;
      assign rd_macro = rd_q;
      assign rd_row_macro = rd_row_in_q;
    end else begin : g_input_direct
      for (genvar r = 0; r < ROWS; r++) begin : g_row_pins
        assign ce_row[r]   = en && (row == ROW_SEL_W'(r));
        assign we_row[r]   = wr;
        assign addr_row[r] = addr_macro;
      end

      assign wd_macro = wr_data_pad;
      assign rd_macro = en && !wr;
      assign rd_row_macro = row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (USE_WIDE) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce_row[r]),
              .we_in  (we_row[r]),
              .addr_in(addr_row[r]),
              .wd_in  (wd_macro[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_data_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ce_row[r]),
              .we_in  (we_row[r]),
              .addr_in(addr_row[r]),
              .wd_in  (wd_macro[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_data_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // READ ROW
    if (ROWS > 1) begin : g_row_select
      logic [ROW_SEL_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (rd_macro) begin
          rd_row_q <= rd_row_macro;
        end
      end

      assign rd_data_macro = rd_data_row[rd_row_q][WIDTH-1:0];
    end else begin : g_row_single
      // only the multi-row arrays read the row
      logic unused_rd_row;

      assign unused_rd_row = ^rd_row_macro;
      assign rd_data_macro = rd_data_row[0][WIDTH-1:0];
    end

    // HOLD
    // A write may change the macro's output, so the word of the last read is kept here and given out
    // from the cycle after the macros read it until the next read.
    always_ff @(posedge clk) begin
      rd_done_q <= rd_macro;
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
    logic en_array;
    logic wr_array;
    logic [ADDR_W-1:0] addr_array;
    logic [WIDTH-1:0] wr_data_array;

    if (INPUT_REG) begin : g_input_reg
      // INPUT REGISTERS
      // As in the macro tiling, these follow en from the first clock edge of reset on.
      logic en_q;
      logic wr_q;
      logic [ADDR_W-1:0] addr_q;
      logic [WIDTH-1:0] wr_data_q;

      always_ff @(posedge clk) begin
        en_q <= en;
      end

      always_ff @(posedge clk) begin
        if (en) begin
          wr_q   <= wr;
          addr_q <= addr;
        end
      end

      always_ff @(posedge clk) begin
        if (en && wr) begin
          wr_data_q <= wr_data;
        end
      end

      assign en_array = en_q;
      assign wr_array = wr_q;
      assign addr_array = addr_q;
      assign wr_data_array = wr_data_q;
    end else begin : g_input_direct
      assign en_array = en;
      assign wr_array = wr;
      assign addr_array = addr;
      assign wr_data_array = wr_data;
    end

    always_ff @(posedge clk) begin
      if (en_array && wr_array) begin
        mem_q[addr_array] <= wr_data_array;
      end
    end

    always_ff @(posedge clk) begin
      if (en_array && !wr_array) begin
        rd_data <= mem_q[addr_array];
      end
    end

  end

endmodule
