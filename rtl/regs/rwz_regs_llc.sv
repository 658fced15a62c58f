// Registers of the last-level cache slices.
module rwz_regs_llc
  import rwz_pkg::*;
#(
    localparam int unsigned NUM_LLC_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    // ACCESS FROM THE REGISTER BLOCK
    input  logic [     APB_ADDR_W-1:0] apb_read_addr,      // setup cycle
    output logic [     APB_DATA_W-1:0] llc_apb_read_data,
    output logic                       llc_apb_mapped,
    output logic                       llc_apb_writable,
    input  logic                       apb_write_valid,
    input  logic [     APB_ADDR_W-1:0] apb_write_addr,     // registered in the setup cycle
    input  logic [     APB_DATA_W-1:0] apb_write_data,
    output logic [NUM_LLC_CLASSES-1:0] llc_irq_class_hit,

    // CONTROL AND COUNTS
    output logic                            reg_pipe_llc_alloc_dis,
    input  llc_count_t [NUM_BANKS-1:0][1:0] pipe_reg_llc_count_s4,

    // ERRORS
    input logic           [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err_valid,
    input llc_err_event_t [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err,

    // ECC INJECTION
    output logic              [NUM_BANKS-1:0] reg_pipe_llc_inj_arm,
    output llc_tag_codeword_t                 reg_pipe_llc_inj_mask,
    input  logic              [NUM_BANKS-1:0] pipe_reg_llc_inj_done,
    output logic              [NUM_BANKS-1:0] reg_llc_inj_arm,
    output llc_codeword_t                     reg_llc_inj_mask,
    input  logic              [NUM_BANKS-1:0] llc_reg_inj_done
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned PERF_KINDS = 3;  // hit, miss, dirty eviction
  localparam int unsigned LANES = 2;
  localparam int unsigned INC_W = $clog2(LANES + 1);
  localparam int unsigned INJ_MASK_W = LLC_WORD_W + LLC_WORD_ECC_W;
  localparam int unsigned INJ_HI_W = INJ_MASK_W - 2 * APB_DATA_W;
  localparam int unsigned ERR_SOURCES = NUM_BANKS * LLC_ERR_SOURCES;
  localparam int unsigned CLASS_BASE = 8;  // class number of LLC_ERR_TAG_CORRECTED
  localparam int unsigned WORD_IDX_W = $clog2(LLC_WORDS);

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;
  typedef logic [INJ_MASK_W-1:0] inj_mask_t;

  typedef struct packed {
    logic [LLC_WORD_ECC_W-1:0] syndrome;
    logic [4:0]                reserved3;
    logic [WORD_IDX_W-1:0]     word;
    logic                      reserved2;
    llc_way_idx_t              way;
    logic [2:0]                reserved1;
    logic [BANK_W-1:0]         bank;
    logic [3:0]                cls;
    logic [1:0]                reserved0;
    logic                      overflow;
    logic                      valid;
  } llc_err_info_t;

  typedef struct packed {
    logic [24:0]           reserved1;
    logic [WORD_IDX_W-1:0] word;
    logic                  reserved0;
    logic                  array;      // data, else tag
    logic [BANK_W-1:0]     bank;
    logic                  arm;
  } llc_inj_ctrl_t;

  // REGISTER OFFSETS
  localparam apb_addr_t ADDR_LLC_CTRL = 12'h080;
  localparam apb_addr_t ADDR_LLC_ERR_INFO = 12'h084;
  localparam apb_addr_t ADDR_LLC_ERR_ADDR_LO = 12'h088;
  localparam apb_addr_t ADDR_LLC_ERR_ADDR_HI = 12'h08C;
  localparam apb_addr_t ADDR_LLC_CNT = 12'h090;  // classes 8 to 11
  localparam apb_addr_t ADDR_LLC_PERF = 12'h0A0;  // kind k, bank b at 8k + 4b
  localparam apb_addr_t ADDR_LLC_INJ_CTRL = 12'h0C0;
  localparam apb_addr_t ADDR_LLC_INJ_MASK_LO = 12'h0C4;
  localparam apb_addr_t ADDR_LLC_INJ_MASK_MID = 12'h0C8;
  localparam apb_addr_t ADDR_LLC_INJ_MASK_HI = 12'h0CC;

  function automatic apb_addr_t cnt_addr(int unsigned index);
    return ADDR_LLC_CNT + apb_addr_t'(4 * index);
  endfunction

  function automatic apb_addr_t perf_addr(int unsigned kind, int unsigned bank);
    return ADDR_LLC_PERF + apb_addr_t'(8 * kind + 4 * bank);
  endfunction

  // DECODE
  logic we_ctrl;
  logic we_err_info;
  logic [NUM_LLC_CLASSES-1:0] we_count;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0] we_perf;
  logic we_inj_ctrl;
  logic we_inj_mask_lo;
  logic we_inj_mask_mid;
  logic we_inj_mask_hi;

  // REGISTERS
  logic alloc_dis_q;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][INC_W-1:0] lane_inc;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][INC_W-1:0] inc_q;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][COUNT_W-1:0] perf_q;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][COUNT_W-1:0] perf_next;
  logic [PERF_KINDS-1:0][NUM_BANKS-1:0][COUNT_W:0] perf_total;
  logic [NUM_BANKS-1:0] inj_arm_q;
  logic [BANK_W-1:0] inj_bank_q;
  logic inj_array_q;  // data, else tag
  logic [WORD_IDX_W-1:0] inj_word_q;
  llc_inj_ctrl_t inj_ctrl_value;
  /* verilator lint_off UNUSEDSIGNAL */
  llc_inj_ctrl_t inj_ctrl_write;  // reserved bits ignored
  /* verilator lint_on UNUSEDSIGNAL */
  inj_mask_t inj_mask_q;
  logic [NUM_BANKS-1:0] inj_done;

  // ERROR LOG
  logic info_valid;
  logic info_overflow;
  /* verilator lint_off UNUSEDSIGNAL */
  llc_err_event_t info;  // count field held at zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LLC_CLASSES-1:0][COUNT_W-1:0] err_count;
  llc_err_info_t info_value;
  logic [PA_W-1:0] info_pa;

  // READ DECODE
  always_comb begin
    info_value = '0;
    if (info_valid) begin
      info_value.valid    = 1'b1;
      info_value.overflow = info_overflow;
      info_value.cls      = 4'(CLASS_BASE) + 4'(info.cls);
      info_value.bank     = info.bank;
      info_value.way      = info.way;
      info_value.word     = WORD_IDX_W'(info.word);
      info_value.syndrome = info.syndrome;
    end
  end

  assign info_pa = {info.line, LINE_OFFSET_W'(0)};

  always_comb begin
    inj_ctrl_value       = '0;
    inj_ctrl_value.arm   = |inj_arm_q;
    inj_ctrl_value.bank  = inj_bank_q;
    inj_ctrl_value.array = inj_array_q;
    inj_ctrl_value.word  = inj_word_q;
  end

  always_comb begin
    llc_apb_read_data = '0;
    llc_apb_mapped    = 1'b1;
    llc_apb_writable  = 1'b1;
    case (apb_read_addr)
      ADDR_LLC_CTRL:         llc_apb_read_data = apb_data_t'(alloc_dis_q);
      ADDR_LLC_ERR_INFO:     llc_apb_read_data = info_value;
      ADDR_LLC_ERR_ADDR_LO: begin
        llc_apb_read_data = info_pa[APB_DATA_W-1:0];
        llc_apb_writable  = 1'b0;
      end
      ADDR_LLC_ERR_ADDR_HI: begin
        llc_apb_read_data = apb_data_t'(info_pa[PA_W-1:APB_DATA_W]);
        llc_apb_writable  = 1'b0;
      end
      ADDR_LLC_INJ_CTRL:     llc_apb_read_data = inj_ctrl_value;
      ADDR_LLC_INJ_MASK_LO:  llc_apb_read_data = inj_mask_q[APB_DATA_W-1:0];
      ADDR_LLC_INJ_MASK_MID: llc_apb_read_data = inj_mask_q[2*APB_DATA_W-1:APB_DATA_W];
      ADDR_LLC_INJ_MASK_HI:  llc_apb_read_data = apb_data_t'(inj_mask_q[INJ_MASK_W-1:2*APB_DATA_W]);
      default: begin
        llc_apb_mapped = 1'b0;
        for (int c = 0; c < NUM_LLC_CLASSES; c++) begin
          if (apb_read_addr == cnt_addr(c)) begin
            llc_apb_read_data = err_count[c];
            llc_apb_mapped    = 1'b1;
          end
        end
        for (int k = 0; k < PERF_KINDS; k++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (apb_read_addr == perf_addr(k, b)) begin
              llc_apb_read_data = perf_q[k][b];
              llc_apb_mapped    = 1'b1;
            end
          end
        end
      end
    endcase
  end

  // WRITE DECODE
  always_comb begin
    we_ctrl         = 1'b0;
    we_err_info     = 1'b0;
    we_count        = '0;
    we_perf         = '0;
    we_inj_ctrl     = 1'b0;
    we_inj_mask_lo  = 1'b0;
    we_inj_mask_mid = 1'b0;
    we_inj_mask_hi  = 1'b0;
    if (apb_write_valid) begin
      case (apb_write_addr)
        ADDR_LLC_CTRL:         we_ctrl = 1'b1;
        ADDR_LLC_ERR_INFO:     we_err_info = 1'b1;
        ADDR_LLC_INJ_CTRL:     we_inj_ctrl = 1'b1;
        ADDR_LLC_INJ_MASK_LO:  we_inj_mask_lo = 1'b1;
        ADDR_LLC_INJ_MASK_MID: we_inj_mask_mid = 1'b1;
        ADDR_LLC_INJ_MASK_HI:  we_inj_mask_hi = 1'b1;
        default: begin
          for (int c = 0; c < NUM_LLC_CLASSES; c++) begin
            we_count[c] = (apb_write_addr == cnt_addr(c));
          end
          for (int k = 0; k < PERF_KINDS; k++) begin
            for (int b = 0; b < NUM_BANKS; b++) begin
              we_perf[k][b] = (apb_write_addr == perf_addr(k, b));
            end
          end
        end
      endcase
    end
  end

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_dis_q <= 1'b0;
    end else if (we_ctrl) begin
      alloc_dis_q <= apb_write_data[0];
    end
  end

  assign reg_pipe_llc_alloc_dis = alloc_dis_q;

  // HIT, MISS AND DIRTY EVICTION COUNTERS
  // The lane events are added up in a register stage first, so they show two cycles after S4 and a
  // clearing write meets the events of its setup cycle, as the error counters do.
  always_comb begin
    lane_inc = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_inc[0][b] = lane_inc[0][b] + INC_W'(pipe_reg_llc_count_s4[b][lane].hit);
        lane_inc[1][b] = lane_inc[1][b] + INC_W'(pipe_reg_llc_count_s4[b][lane].miss);
        lane_inc[2][b] = lane_inc[2][b] + INC_W'(pipe_reg_llc_count_s4[b][lane].dirty_evict);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
    end else begin
      inc_q <= lane_inc;
    end
  end

  always_comb begin
    for (int k = 0; k < PERF_KINDS; k++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        perf_total[k][b] = {1'b0, perf_q[k][b]} + (COUNT_W + 1)'(inc_q[k][b]);
        if (we_perf[k][b]) begin
          perf_next[k][b] = COUNT_W'(inc_q[k][b]);
        end else if (perf_total[k][b][COUNT_W]) begin
          perf_next[k][b] = '1;
        end else begin
          perf_next[k][b] = perf_total[k][b][COUNT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_q <= '0;
    end else begin
      for (int k = 0; k < PERF_KINDS; k++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (we_perf[k][b] || (inc_q[k][b] != '0)) begin
            perf_q[k][b] <= perf_next[k][b];
          end
        end
      end
    end
  end

  // ERROR LOG
  // uncorrected tag, uncorrected data, corrected tag, corrected data
  localparam llc_err_class_e LLC_CAPTURE_ORDER[NUM_LLC_CLASSES] = '{
      LLC_ERR_TAG_UNCORRECTED,
      LLC_ERR_DATA_UNCORRECTED,
      LLC_ERR_TAG_CORRECTED,
      LLC_ERR_DATA_CORRECTED
  };

  // The word and the syndrome's parity bit belong to data errors only, and the count is never kept.
  localparam llc_err_class_e LLC_CLASS_MASK = llc_err_class_e'('1);
  localparam logic [LLC_WORD_ECC_W-1:0] TAG_SYNDROME_MASK = {1'b0, {(LLC_WORD_ECC_W - 1) {1'b1}}};
  localparam llc_err_event_t KEEP_TAG = '{
      cls: LLC_CLASS_MASK,
      bank: '1,
      line: '1,
      way: '1,
      syndrome: TAG_SYNDROME_MASK,
      default: '0
  };
  localparam llc_err_event_t KEEP_DATA = '{
      cls: LLC_CLASS_MASK,
      bank: '1,
      line: '1,
      way: '1,
      word: '1,
      syndrome: '1,
      default: '0
  };
  localparam llc_err_event_t LLC_CAPTURE_KEEP[NUM_LLC_CLASSES] = '{
      KEEP_TAG,
      KEEP_TAG,
      KEEP_DATA,
      KEEP_DATA
  };

  rwz_regs_err_log #(
      .EVENT_T      (llc_err_event_t),
      .CLASS_T      (llc_err_class_e),
      .NUM_CLASSES  (NUM_LLC_CLASSES),
      .EVENT_COUNT_W(LLC_ERR_COUNT_W),
      .NUM_SOURCES  (ERR_SOURCES),
      .CAPTURE_ORDER(LLC_CAPTURE_ORDER),
      .CAPTURE_KEEP (LLC_CAPTURE_KEEP)
  ) u_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .src_log_err_valid    (bank_llc_err_valid),
      .src_log_err          (bank_llc_err),
      .reg_log_info_clear   (we_err_info && apb_write_data[0]),
      .reg_log_count_clear  (we_count),
      .log_reg_class_hit    (llc_irq_class_hit),
      .log_reg_info_valid   (info_valid),
      .log_reg_info_overflow(info_overflow),
      .log_reg_info         (info),
      .log_reg_count        (err_count)
  );

  // ECC INJECTION
  // ARM is kept per bank and drives the tag or the data array by ARRAY. A write of the control
  // replaces it, also in the cycle of a done.
  assign inj_ctrl_write = llc_inj_ctrl_t'(apb_write_data);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      inj_done[b] = inj_array_q ? llc_reg_inj_done[b] : pipe_reg_llc_inj_done[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_arm_q   <= '0;
      inj_bank_q  <= '0;
      inj_array_q <= 1'b0;
      inj_word_q  <= '0;
      inj_mask_q  <= '0;
    end else begin
      if (we_inj_ctrl) begin
        inj_bank_q  <= inj_ctrl_write.bank;
        inj_array_q <= inj_ctrl_write.array;
        inj_word_q  <= inj_ctrl_write.word;
        for (int b = 0; b < NUM_BANKS; b++) begin
          inj_arm_q[b] <= inj_ctrl_write.arm && (inj_ctrl_write.bank == BANK_W'(b));
        end
      end else begin
        inj_arm_q <= inj_arm_q & ~inj_done;
      end
      if (we_inj_mask_lo) begin
        inj_mask_q[APB_DATA_W-1:0] <= apb_write_data;
      end
      if (we_inj_mask_mid) begin
        inj_mask_q[2*APB_DATA_W-1:APB_DATA_W] <= apb_write_data;
      end
      if (we_inj_mask_hi) begin
        inj_mask_q[INJ_MASK_W-1:2*APB_DATA_W] <= apb_write_data[INJ_HI_W-1:0];
      end
    end
  end

  assign reg_pipe_llc_inj_arm  = inj_arm_q & {NUM_BANKS{!inj_array_q}};
  assign reg_pipe_llc_inj_mask = inj_mask_q[LLC_TAG_CODEWORD_W-1:0];
  assign reg_llc_inj_arm       = inj_arm_q & {NUM_BANKS{inj_array_q}};

  // word WORD's data bits and check bits, laid out {check, data}
  always_comb begin
    reg_llc_inj_mask = '0;
    for (int i = 0; i < LLC_WORDS; i++) begin
      if (inj_word_q == WORD_IDX_W'(i)) begin
        reg_llc_inj_mask[LLC_WORD_W*i+:LLC_WORD_W] = inj_mask_q[LLC_WORD_W-1:0];
        reg_llc_inj_mask[LINE_W+LLC_WORD_ECC_W*i+:LLC_WORD_ECC_W] =
            inj_mask_q[INJ_MASK_W-1:LLC_WORD_W];
      end
    end
  end

endmodule
