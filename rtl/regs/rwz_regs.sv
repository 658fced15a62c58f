// APB4 register block of the home node.
module rwz_regs
  import rwz_pkg::*;
#(
    parameter int unsigned NUM_ERR_SOURCES = 19
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] apb_pprot,    // every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    node_irq,

    // DECODE AND POLICY
    output core_vec_t [NUM_DOMAINS-1:0] reg_dec_shadow_dmask,
    output win_t      [NUM_WINDOWS-1:0] reg_dec_shadow_win,
    output logic                        reg_dec_strict,
    input  core_vec_t [NUM_DOMAINS-1:0] dec_reg_active_dmask,
    input  win_t      [NUM_WINDOWS-1:0] dec_active_win,

    // RECONFIGURATION ENGINE
    output logic                    reg_rcfg_cmd_valid,
    output rcfg_cmd_t               reg_rcfg_cmd,
    input  logic                    rcfg_reg_busy,
    input  rcfg_op_e                rcfg_reg_op,
    input  logic      [EPOCH_W-1:0] rcfg_reg_epoch,
    input  logic                    rcfg_reg_done,
    input  logic                    swp_reg_init_busy,

    // ERROR EVENTS
    input logic       [NUM_ERR_SOURCES-1:0] src_reg_err_valid,
    input err_event_t [NUM_ERR_SOURCES-1:0] src_reg_err,

    // ECC INJECTION
    output logic         [NUM_BANKS-1:0] reg_pipe_inj_arm,
    output sf_codeword_t                 reg_pipe_inj_mask,
    input  logic         [NUM_BANKS-1:0] pipe_reg_inj_done,

    // LAST-LEVEL CACHE
    output logic                                                   reg_pipe_llc_alloc_dis,
    input  llc_count_t        [NUM_BANKS-1:0][                1:0] pipe_reg_llc_count_s4,
    input  logic              [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err_valid,
    input  llc_err_event_t    [NUM_BANKS-1:0][LLC_ERR_SOURCES-1:0] bank_llc_err,
    output logic              [NUM_BANKS-1:0]                      reg_pipe_llc_inj_arm,
    output llc_tag_codeword_t                                      reg_pipe_llc_inj_mask,
    input  logic              [NUM_BANKS-1:0]                      pipe_reg_llc_inj_done,
    output logic              [NUM_BANKS-1:0]                      reg_llc_inj_arm,
    output llc_codeword_t                                          reg_llc_inj_mask,
    input  logic              [NUM_BANKS-1:0]                      llc_reg_inj_done
);

  localparam int unsigned NUM_ERR_CLASSES = 8;
  localparam int unsigned NUM_LLC_CLASSES = 4;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned IRQ_W = NUM_ERR_CLASSES + 1 + NUM_LLC_CLASSES;
  localparam int unsigned IRQ_CMD_DONE = NUM_ERR_CLASSES;
  localparam int unsigned IRQ_LLC_LSB = IRQ_CMD_DONE + 1;  // classes 8 to 11
  localparam int unsigned INJ_HI_W = SF_CODEWORD_W - APB_DATA_W;
  localparam int unsigned LOG_SOURCES = NUM_ERR_SOURCES + 1;  // own refused commands last

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  // REGISTER OFFSETS
  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_BUILD = 12'h004;
  localparam apb_addr_t ADDR_MODE = 12'h008;
  localparam apb_addr_t ADDR_STATUS = 12'h00C;
  localparam apb_addr_t ADDR_IRQ_STATUS = 12'h010;
  localparam apb_addr_t ADDR_IRQ_ENABLE = 12'h014;
  localparam apb_addr_t ADDR_RCFG_CMD = 12'h020;
  localparam apb_addr_t ADDR_MAINT_BASE = 12'h024;
  localparam apb_addr_t ADDR_MAINT_LIMIT = 12'h028;
  localparam apb_addr_t ADDR_ERR_INFO = 12'h040;
  localparam apb_addr_t ADDR_ERR_ADDR_LO = 12'h044;
  localparam apb_addr_t ADDR_ERR_ADDR_HI = 12'h048;
  localparam apb_addr_t ADDR_CNT = 12'h050;  // one per class, 4 bytes apart
  localparam apb_addr_t ADDR_ECC_INJ_CTRL = 12'h070;
  localparam apb_addr_t ADDR_ECC_INJ_MASK_LO = 12'h074;
  localparam apb_addr_t ADDR_ECC_INJ_MASK_HI = 12'h078;
  localparam apb_addr_t ADDR_LLC = 12'h080;  // block of the LLC registers
  localparam apb_addr_t ADDR_DMASK = 12'h100;
  localparam apb_addr_t ADDR_SHADOW_DMASK = 12'h120;
  localparam apb_addr_t ADDR_WIN = 12'h200;
  localparam apb_addr_t ADDR_SHADOW_WIN = 12'h300;

  // ADDRESS FIELDS
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned BASE_W = 7;  // fixed registers below 0x080, LLC registers above
  localparam int unsigned DMASK_BLOCK_LSB = WORD_LSB + DOMAIN_W;
  localparam int unsigned WIN_FIELD_W = 2;
  localparam int unsigned WIN_IDX_LSB = WORD_LSB + WIN_FIELD_W;
  localparam int unsigned WIN_BLOCK_LSB = WIN_IDX_LSB + WINDOW_W;
  localparam int unsigned COUNT_WORD_W = BASE_W - WORD_LSB;
  localparam int unsigned COUNT_IDX_W = $clog2(NUM_ERR_CLASSES);

  localparam logic [WIN_FIELD_W-1:0] WIN_FIELD_BASE = 2'd0;
  localparam logic [WIN_FIELD_W-1:0] WIN_FIELD_LIMIT = 2'd1;
  localparam logic [WIN_FIELD_W-1:0] WIN_FIELD_CTRL = 2'd2;

  function automatic logic in_block(apb_addr_t addr, apb_addr_t base, int unsigned lsb);
    return (addr >> lsb) == (base >> lsb);
  endfunction

  // readable command bits
  function automatic apb_data_t cmd_fields();
    reg_rcfg_cmd_t fields;
    fields           = '1;
    fields.reserved0 = '0;
    fields.reserved1 = '0;
    fields.reserved2 = '0;
    fields.reserved3 = '0;
    return apb_data_t'(fields);
  endfunction

  // FIXED VALUES
  localparam apb_data_t ID_VALUE = {16'h525A, 8'd1, 8'd1};  // "RZ", release 1.1
  localparam apb_data_t BUILD_VALUE = {8'(LLC_WAYS), 8'(TRK_ENTRIES), 8'(SET_W), 8'(NUM_CORES)};
  localparam apb_data_t CMD_MASK = cmd_fields();
  localparam logic [IRQ_W-1:0] IRQ_ENABLE_RESET = (IRQ_W'(1) << IRQ_CMD_DONE) |
      (IRQ_W'(1) << ERR_ECC_UNCORRECTED) | (IRQ_W'(1) << (IRQ_LLC_LSB + int'(LLC_ERR_TAG_UNCORRECTED))) |
      (IRQ_W'(1) << (IRQ_LLC_LSB + int'(LLC_ERR_DATA_UNCORRECTED)));

  // APB STATE
  logic ready_q;
  logic error_q;
  logic refuse_q;
  apb_data_t rdata_q;
  apb_addr_t addr_q;
  logic take_setup;
  logic access;
  logic write_fire;

  // ADDRESS DECODE
  logic addr_mapped;
  logic addr_writable;
  logic addr_locked;  // refused while a command runs
  logic addr_cmd;
  apb_data_t read_data;
  logic access_error;
  logic access_refuse;
  logic busy;
  reg_status_t status_value;
  reg_err_info_t err_info_value;
  logic [COUNT_WORD_W-1:0] read_count_word;
  logic read_count_hit;
  logic [COUNT_IDX_W-1:0] read_count_index;
  logic [COUNT_WORD_W-1:0] write_count_word;
  logic write_count_hit;
  logic [COUNT_IDX_W-1:0] write_count_index;

  // WRITE ENABLES
  logic we_mode;
  logic we_irq_status;
  logic we_irq_enable;
  logic we_cmd;
  logic we_maint_base;
  logic we_maint_limit;
  logic we_err_info;
  logic [NUM_ERR_CLASSES-1:0] we_count;
  logic we_inj_ctrl;
  logic we_inj_mask_lo;
  logic we_inj_mask_hi;
  logic [NUM_DOMAINS-1:0] we_shadow_dmask;
  logic [NUM_WINDOWS-1:0] we_shadow_base;
  logic [NUM_WINDOWS-1:0] we_shadow_limit;
  logic [NUM_WINDOWS-1:0] we_shadow_ctrl;

  // REGISTERS
  logic strict_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_next;
  logic irq_q;
  apb_data_t cmd_value_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg_rcfg_cmd_t cmd_write;  // reserved bits ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_valid_q;
  rcfg_cmd_t cmd_q;
  page_t maint_base_q;
  page_t maint_limit_q;
  core_vec_t [NUM_DOMAINS-1:0] shadow_dmask_q;
  win_t [NUM_WINDOWS-1:0] shadow_win_q;
  logic [NUM_BANKS-1:0] inj_arm_q;
  logic [BANK_W-1:0] inj_bank_q;
  sf_codeword_t inj_mask_q;
  logic refused_q;

  // ERROR LOG
  logic [LOG_SOURCES-1:0] log_err_valid;
  err_event_t [LOG_SOURCES-1:0] log_err;
  err_event_t refused_event;
  logic [NUM_ERR_CLASSES-1:0] log_class_hit;
  logic info_valid;
  logic info_overflow;
  /* verilator lint_off UNUSEDSIGNAL */
  err_event_t info;  // count field held at zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_ERR_CLASSES-1:0][COUNT_W-1:0] err_count;
  logic [PA_W-1:0] info_pa;

  // LLC REGISTERS
  apb_data_t llc_read_data;
  logic llc_mapped;
  logic llc_writable;
  logic [NUM_LLC_CLASSES-1:0] llc_class_hit;

  // COUNTER DECODE
  // The read is decoded in the setup cycle, the write from the registered address.
  assign read_count_word = apb_paddr[BASE_W-1:WORD_LSB] - ADDR_CNT[BASE_W-1:WORD_LSB];
  assign read_count_hit = in_block(apb_paddr, ADDR_ID, BASE_W) &&
      (apb_paddr[BASE_W-1:WORD_LSB] >= ADDR_CNT[BASE_W-1:WORD_LSB]) &&
      (read_count_word < COUNT_WORD_W'(NUM_ERR_CLASSES));
  assign read_count_index = read_count_word[COUNT_IDX_W-1:0];
  assign write_count_word = addr_q[BASE_W-1:WORD_LSB] - ADDR_CNT[BASE_W-1:WORD_LSB];
  assign write_count_hit = in_block(addr_q, ADDR_ID, BASE_W) &&
      (addr_q[BASE_W-1:WORD_LSB] >= ADDR_CNT[BASE_W-1:WORD_LSB]) &&
      (write_count_word < COUNT_WORD_W'(NUM_ERR_CLASSES));
  assign write_count_index = write_count_word[COUNT_IDX_W-1:0];

  assign busy = rcfg_reg_busy || swp_reg_init_busy || cmd_valid_q;

  // STATUS AND ERROR INFO VALUES
  always_comb begin
    status_value       = '0;
    status_value.busy  = busy;
    status_value.init  = swp_reg_init_busy;
    status_value.op    = cmd_valid_q ? cmd_q.op : rcfg_reg_op;  // the engine shows the op a cycle later
    status_value.epoch = rcfg_reg_epoch;
  end

  always_comb begin
    err_info_value          = '0;
    err_info_value.valid    = info_valid;
    err_info_value.overflow = info_overflow;
    err_info_value.cls      = info.cls;
    err_info_value.bank     = info.bank;
    err_info_value.core     = REG_CORE_W'(info.core);
    err_info_value.way      = info.way;
    err_info_value.syndrome = info.syndrome;
  end

  // READ DECODE
  always_comb begin
    window_idx_t index;
    logic [WIN_FIELD_W-1:0] field;

    read_data     = '0;
    addr_mapped   = 1'b0;
    addr_writable = 1'b0;
    addr_locked   = 1'b0;
    addr_cmd      = 1'b0;
    index         = apb_paddr[WIN_IDX_LSB+:WINDOW_W];
    field         = apb_paddr[WORD_LSB+:WIN_FIELD_W];

    if (apb_paddr[WORD_LSB-1:0] == '0) begin
      if (in_block(apb_paddr, ADDR_ID, BASE_W)) begin
        addr_mapped   = 1'b1;
        addr_writable = 1'b1;
        case (apb_paddr)
          ADDR_ID: begin
            read_data     = ID_VALUE;
            addr_writable = 1'b0;
          end
          ADDR_BUILD: begin
            read_data     = BUILD_VALUE;
            addr_writable = 1'b0;
          end
          ADDR_MODE:            read_data = apb_data_t'(strict_q);
          ADDR_STATUS: begin
            read_data     = status_value;
            addr_writable = 1'b0;
          end
          ADDR_IRQ_STATUS:      read_data = apb_data_t'(irq_status_q);
          ADDR_IRQ_ENABLE:      read_data = apb_data_t'(irq_enable_q);
          ADDR_RCFG_CMD: begin
            read_data   = cmd_value_q;
            addr_locked = 1'b1;
            addr_cmd    = 1'b1;
          end
          ADDR_MAINT_BASE: begin
            read_data   = apb_data_t'(maint_base_q);
            addr_locked = 1'b1;
          end
          ADDR_MAINT_LIMIT: begin
            read_data   = apb_data_t'(maint_limit_q);
            addr_locked = 1'b1;
          end
          ADDR_ERR_INFO:        read_data = err_info_value;
          ADDR_ERR_ADDR_LO: begin
            read_data     = info_pa[APB_DATA_W-1:0];
            addr_writable = 1'b0;
          end
          ADDR_ERR_ADDR_HI: begin
            read_data     = apb_data_t'(info_pa[PA_W-1:APB_DATA_W]);
            addr_writable = 1'b0;
          end
          ADDR_ECC_INJ_CTRL: begin
            read_data[0] = |inj_arm_q;
            read_data[1] = inj_bank_q;
          end
          ADDR_ECC_INJ_MASK_LO: read_data = inj_mask_q[APB_DATA_W-1:0];
          ADDR_ECC_INJ_MASK_HI: read_data = apb_data_t'(inj_mask_q[SF_CODEWORD_W-1:APB_DATA_W]);
          default: begin
            if (read_count_hit) begin
              read_data = err_count[read_count_index];
            end else begin
              addr_mapped   = 1'b0;
              addr_writable = 1'b0;
            end
          end
        endcase
      end else if (in_block(apb_paddr, ADDR_LLC, BASE_W)) begin
        addr_mapped   = llc_mapped;
        addr_writable = llc_mapped && llc_writable;
        read_data     = llc_read_data;
      end else if (in_block(apb_paddr, ADDR_DMASK, DMASK_BLOCK_LSB)) begin
        addr_mapped = 1'b1;
        read_data   = apb_data_t'(dec_reg_active_dmask[apb_paddr[WORD_LSB+:DOMAIN_W]]);
      end else if (in_block(apb_paddr, ADDR_SHADOW_DMASK, DMASK_BLOCK_LSB)) begin
        addr_mapped   = 1'b1;
        addr_writable = 1'b1;
        addr_locked   = 1'b1;
        read_data     = apb_data_t'(shadow_dmask_q[apb_paddr[WORD_LSB+:DOMAIN_W]]);
      end else if (in_block(apb_paddr, ADDR_WIN, WIN_BLOCK_LSB) && (field <= WIN_FIELD_CTRL)) begin
        addr_mapped = 1'b1;
        case (field)
          WIN_FIELD_BASE: read_data = apb_data_t'(dec_active_win[index].base);
          WIN_FIELD_LIMIT: read_data = apb_data_t'(dec_active_win[index].limit);
          default: read_data = apb_data_t'(dec_active_win[index].nc);
        endcase
      end else if (in_block(apb_paddr, ADDR_SHADOW_WIN, WIN_BLOCK_LSB) && (field <= WIN_FIELD_CTRL)) begin
        addr_mapped   = 1'b1;
        addr_writable = 1'b1;
        addr_locked   = 1'b1;
        case (field)
          WIN_FIELD_BASE: read_data = apb_data_t'(shadow_win_q[index].base);
          WIN_FIELD_LIMIT: read_data = apb_data_t'(shadow_win_q[index].limit);
          default: read_data = apb_data_t'(shadow_win_q[index].nc);
        endcase
      end
    end
  end

  // ACCESS CHECK
  always_comb begin
    access_error  = !addr_mapped;
    access_refuse = 1'b0;
    if (apb_pwrite) begin
      if (apb_pstrb != '1 || !addr_writable) begin
        access_error = 1'b1;
      end else if (addr_locked && busy) begin
        access_error  = 1'b1;
        access_refuse = addr_cmd;
      end
    end
  end

  // APB HANDSHAKE
  // The transfer is decoded in its setup cycle, so PREADY, PSLVERR and PRDATA leave from flops and
  // the access phase completes in its first cycle. A transfer whose setup cycle fell in reset is
  // decoded in its first access cycle after reset and completes one cycle later.
  assign take_setup = apb_psel && !(apb_penable && ready_q);
  assign access = ready_q && apb_psel && apb_penable;
  assign write_fire = access && apb_pwrite && !error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= 1'b0;
      error_q  <= 1'b0;
      refuse_q <= 1'b0;
      rdata_q  <= '0;
      addr_q   <= '0;
    end else begin
      ready_q <= take_setup;
      if (take_setup) begin
        error_q  <= access_error;
        refuse_q <= access_refuse;
        rdata_q  <= apb_pwrite ? '0 : read_data;
        addr_q   <= apb_paddr;
      end else if (access) begin
        error_q  <= 1'b0;
        refuse_q <= 1'b0;
        rdata_q  <= '0;
      end
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = ready_q && error_q;
  assign apb_prdata  = rdata_q;

  // WRITE DECODE
  // The address was registered in the setup cycle, so the write enables leave flops.
  always_comb begin
    we_mode         = 1'b0;
    we_irq_status   = 1'b0;
    we_irq_enable   = 1'b0;
    we_cmd          = 1'b0;
    we_maint_base   = 1'b0;
    we_maint_limit  = 1'b0;
    we_err_info     = 1'b0;
    we_count        = '0;
    we_inj_ctrl     = 1'b0;
    we_inj_mask_lo  = 1'b0;
    we_inj_mask_hi  = 1'b0;
    we_shadow_dmask = '0;
    we_shadow_base  = '0;
    we_shadow_limit = '0;
    we_shadow_ctrl  = '0;
    if (write_fire) begin
      case (addr_q)
        ADDR_MODE: we_mode = 1'b1;
        ADDR_IRQ_STATUS: we_irq_status = 1'b1;
        ADDR_IRQ_ENABLE: we_irq_enable = 1'b1;
        ADDR_RCFG_CMD: we_cmd = 1'b1;
        ADDR_MAINT_BASE: we_maint_base = 1'b1;
        ADDR_MAINT_LIMIT: we_maint_limit = 1'b1;
        ADDR_ERR_INFO: we_err_info = 1'b1;
        ADDR_ECC_INJ_CTRL: we_inj_ctrl = 1'b1;
        ADDR_ECC_INJ_MASK_LO: we_inj_mask_lo = 1'b1;
        ADDR_ECC_INJ_MASK_HI: we_inj_mask_hi = 1'b1;
        default: begin
          if (write_count_hit) begin
            we_count[write_count_index] = 1'b1;
          end
          if (in_block(addr_q, ADDR_SHADOW_DMASK, DMASK_BLOCK_LSB)) begin
            we_shadow_dmask[addr_q[WORD_LSB+:DOMAIN_W]] = 1'b1;
          end
          if (in_block(addr_q, ADDR_SHADOW_WIN, WIN_BLOCK_LSB)) begin
            case (addr_q[WORD_LSB+:WIN_FIELD_W])
              WIN_FIELD_BASE: we_shadow_base[addr_q[WIN_IDX_LSB+:WINDOW_W]] = 1'b1;
              WIN_FIELD_LIMIT: we_shadow_limit[addr_q[WIN_IDX_LSB+:WINDOW_W]] = 1'b1;
              WIN_FIELD_CTRL: we_shadow_ctrl[addr_q[WIN_IDX_LSB+:WINDOW_W]] = 1'b1;
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // MODE AND SHADOW SET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_q      <= 1'b0;
      maint_base_q  <= '0;
      maint_limit_q <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        shadow_dmask_q[d] <= (d == 0) ? '1 : '0;
      end
      shadow_win_q <= '0;
    end else begin
      if (we_mode) begin
        strict_q <= apb_pwdata[0];
      end
      if (we_maint_base) begin
        maint_base_q <= apb_pwdata[PAGE_W-1:0];
      end
      if (we_maint_limit) begin
        maint_limit_q <= apb_pwdata[PAGE_W-1:0];
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (we_shadow_dmask[d]) begin
          shadow_dmask_q[d] <= apb_pwdata[NUM_CORES-1:0];
        end
      end
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (we_shadow_base[w]) begin
          shadow_win_q[w].base <= apb_pwdata[PAGE_W-1:0];
        end
        if (we_shadow_limit[w]) begin
          shadow_win_q[w].limit <= apb_pwdata[PAGE_W-1:0];
        end
        if (we_shadow_ctrl[w]) begin
          shadow_win_q[w].nc <= apb_pwdata[0];
        end
      end
    end
  end

  assign reg_dec_strict = strict_q;
  assign reg_dec_shadow_dmask = shadow_dmask_q;
  assign reg_dec_shadow_win = shadow_win_q;

  // COMMAND
  // The command pulse counts as busy in its own cycle, so the next transfer's setup already sees
  // BUSY before the reconfiguration engine raises its own.
  assign cmd_write = reg_rcfg_cmd_t'(apb_pwdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_value_q <= '0;
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
      refused_q   <= 1'b0;
    end else begin
      cmd_valid_q <= we_cmd && (cmd_write.op != CMD_NONE);
      refused_q   <= access && refuse_q;
      if (we_cmd) begin
        cmd_value_q           <= apb_pwdata & CMD_MASK;
        cmd_q.op              <= cmd_write.op;
        cmd_q.window          <= cmd_write.window;
        cmd_q.maint_clean_inv <= cmd_write.maint_op;
        cmd_q.maint_llc       <= cmd_write.target;
        cmd_q.scope           <= cmd_write.scope;
        cmd_q.arg             <= cmd_write.arg;
        cmd_q.maint_base      <= maint_base_q;
        cmd_q.maint_limit     <= maint_limit_q;
      end
    end
  end

  assign reg_rcfg_cmd_valid = cmd_valid_q;
  assign reg_rcfg_cmd = cmd_q;

  // ERROR LOG
  always_comb begin
    refused_event       = '0;
    refused_event.cls   = ERR_COMMAND;
    refused_event.count = ERR_COUNT_W'(1);
  end

  assign log_err_valid = {refused_q, src_reg_err_valid};
  assign log_err = {refused_event, src_reg_err};

  // The uncorrected tag error is captured first, then the lowest class number.
  localparam err_class_e ERR_CAPTURE_ORDER[NUM_ERR_CLASSES] = '{
      ERR_ECC_UNCORRECTED,
      ERR_ECC_CORRECTED,
      ERR_DOMAIN,
      ERR_PROTOCOL,
      ERR_MEM_READ,
      ERR_MEM_WRITE,
      ERR_BYPASS_DECODE,
      ERR_COMMAND
  };

  // Fields that a class does not use are captured as zero, as is the count.
  localparam err_class_e ERR_CLASS_MASK = err_class_e'('1);
  localparam err_event_t ERR_CAPTURE_KEEP[NUM_ERR_CLASSES] = '{
      '{cls: ERR_CLASS_MASK, bank: '1, line: '1, way: '1, syndrome: '1, default: '0},
      '{cls: ERR_CLASS_MASK, bank: '1, line: '1, way: '1, syndrome: '1, default: '0},
      '{cls: ERR_CLASS_MASK, bank: '1, line: '1, core: '1, default: '0},
      '{cls: ERR_CLASS_MASK, bank: '1, line: '1, core: '1, default: '0},
      '{cls: ERR_CLASS_MASK, bank: '1, line: '1, default: '0},
      '{cls: ERR_CLASS_MASK, bank: '1, line: '1, default: '0},
      '{cls: ERR_CLASS_MASK, line: '1, default: '0},
      '{cls: ERR_CLASS_MASK, default: '0}
  };

  rwz_regs_err_log #(
      .EVENT_T      (err_event_t),
      .CLASS_T      (err_class_e),
      .NUM_CLASSES  (NUM_ERR_CLASSES),
      .EVENT_COUNT_W(ERR_COUNT_W),
      .NUM_SOURCES  (LOG_SOURCES),
      .CAPTURE_ORDER(ERR_CAPTURE_ORDER),
      .CAPTURE_KEEP (ERR_CAPTURE_KEEP)
  ) u_err_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .src_log_err_valid    (log_err_valid),
      .src_log_err          (log_err),
      .reg_log_info_clear   (we_err_info && apb_pwdata[0]),
      .reg_log_count_clear  (we_count),
      .log_reg_class_hit    (log_class_hit),
      .log_reg_info_valid   (info_valid),
      .log_reg_info_overflow(info_overflow),
      .log_reg_info         (info),
      .log_reg_count        (err_count)
  );

  assign info_pa = {info.line, LINE_OFFSET_W'(0)};

  // INTERRUPT
  // A cause that arrives in the cycle of its write-one-to-clear stays set.
  always_comb begin
    irq_status_next = irq_status_q;
    if (we_irq_status) begin
      irq_status_next = irq_status_next & ~apb_pwdata[IRQ_W-1:0];
    end
    irq_status_next[NUM_ERR_CLASSES-1:0] = irq_status_next[NUM_ERR_CLASSES-1:0] | log_class_hit;
    irq_status_next[IRQ_CMD_DONE] = irq_status_next[IRQ_CMD_DONE] || rcfg_reg_done;
    irq_status_next[IRQ_LLC_LSB+:NUM_LLC_CLASSES] = irq_status_next[IRQ_LLC_LSB+:NUM_LLC_CLASSES] |
        llc_class_hit;
    irq_enable_next = we_irq_enable ? apb_pwdata[IRQ_W-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= IRQ_ENABLE_RESET;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign node_irq = irq_q;

  // ECC INJECTION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_arm_q  <= '0;
      inj_bank_q <= '0;
      inj_mask_q <= '0;
    end else begin
      if (we_inj_ctrl) begin
        inj_bank_q <= apb_pwdata[1];
        for (int b = 0; b < NUM_BANKS; b++) begin
          inj_arm_q[b] <= apb_pwdata[0] && (apb_pwdata[1] == BANK_W'(b));
        end
      end else begin
        inj_arm_q <= inj_arm_q & ~pipe_reg_inj_done;
      end
      if (we_inj_mask_lo) begin
        inj_mask_q[APB_DATA_W-1:0] <= apb_pwdata;
      end
      if (we_inj_mask_hi) begin
        inj_mask_q[SF_CODEWORD_W-1:APB_DATA_W] <= apb_pwdata[INJ_HI_W-1:0];
      end
    end
  end

  assign reg_pipe_inj_arm  = inj_arm_q;
  assign reg_pipe_inj_mask = inj_mask_q;

  // LLC REGISTERS
  rwz_regs_llc u_llc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_read_addr         (apb_paddr),
      .llc_apb_read_data     (llc_read_data),
      .llc_apb_mapped        (llc_mapped),
      .llc_apb_writable      (llc_writable),
      .apb_write_valid       (write_fire && in_block(addr_q, ADDR_LLC, BASE_W)),
      .apb_write_addr        (addr_q),
      .apb_write_data        (apb_pwdata),
      .llc_irq_class_hit     (llc_class_hit),
      .reg_pipe_llc_alloc_dis(reg_pipe_llc_alloc_dis),
      .pipe_reg_llc_count_s4 (pipe_reg_llc_count_s4),
      .bank_llc_err_valid    (bank_llc_err_valid),
      .bank_llc_err          (bank_llc_err),
      .reg_pipe_llc_inj_arm  (reg_pipe_llc_inj_arm),
      .reg_pipe_llc_inj_mask (reg_pipe_llc_inj_mask),
      .pipe_reg_llc_inj_done (pipe_reg_llc_inj_done),
      .reg_llc_inj_arm       (reg_llc_inj_arm),
      .reg_llc_inj_mask      (reg_llc_inj_mask),
      .llc_reg_inj_done      (llc_reg_inj_done)
  );

endmodule
