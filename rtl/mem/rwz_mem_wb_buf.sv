// Writeback buffer and AXI write channels of one bank.
module rwz_mem_wb_buf
  import rwz_pkg::*;
#(
    localparam int unsigned LANES = 2,
    localparam int unsigned DEP_PORTS = LANES + 1  // beat stage, then one join port per lane
) (
    input logic clk,
    input logic rst_n,
    input logic live,   // live after first edge

    // WRITERS
    input  logic         ing_mem_wb_valid,
    input  wb_beat_t     ing_mem_wb,
    output logic         mem_ing_wb_ready,
    output wb_slot_t     mem_ing_wb_slot,   // slot of a beat 0 taken in this cycle
    input  logic         snp_mem_wb_valid,
    input  wb_beat_t     snp_mem_wb,
    output logic         mem_snp_wb_ready,
    input  logic         byp_mem_wb_valid,
    input  byp_wb_beat_t byp_mem_wb,
    output logic         mem_byp_wb_ready,

    // SLICE SLOTS
    output logic     [LANES-1:0] mem_pipe_wb_free,
    output wb_slot_t [LANES-1:0] mem_pipe_wb_slot,
    input  logic     [LANES-1:0] pipe_mem_wb_may_take_s3,
    input  logic     [LANES-1:0] pipe_mem_wb_take_valid_s3,
    input  wb_take_t [LANES-1:0] pipe_mem_wb_take_s3,
    input  logic     [LANES-1:0] pipe_mem_wb_join_valid_s3,
    input  wb_join_t [LANES-1:0] pipe_mem_wb_join_s3,
    output logic     [      1:0] mem_trk_wb_kept_valid,      // snoop data, then bypass data
    output wb_kept_t [      1:0] mem_trk_wb_kept,

    // DATA UNIT
    input  logic                                llc_mem_wb_rd_valid,
    input  wb_slot_t                            llc_mem_wb_rd_slot,
    output logic                                mem_llc_wb_rd_ready,
    output beat_t          [BEATS_PER_LINE-1:0] mem_llc_wb_rd_data,
    output line_strb_t                          mem_llc_wb_rd_strb,
    input  logic                                llc_mem_wb_wr_valid,
    input  llc_wb_wr_t                          llc_mem_wb_wr,
    output logic                                mem_llc_wb_wr_ready,
    input  logic           [     SUBARRAYS-1:0] llc_mem_rd_done_valid,
    input  llc_data_done_t [     SUBARRAYS-1:0] llc_mem_rd_done,
    input  logic           [     SUBARRAYS-1:0] llc_mem_wr_done_valid,
    input  llc_data_done_t [     SUBARRAYS-1:0] llc_mem_wr_done,

    // BYPASS PIECES
    output logic       mem_trk_byp_wr_done_valid,
    output trk_idx_t   mem_trk_byp_wr_done_entry,
    output logic       mem_byp_b_valid,
    output byp_bresp_t mem_byp_b,

    // READ ORDERING
    input  line_addr_t                 s3_check_line,
    output logic                       s3_check_hit,     // earlier write awaits B
    output wb_slot_t                   s3_check_slot,    // the youngest such write
    input  line_addr_t                 trk_check_line,
    output logic                       trk_check_hit,
    output wb_slot_t                   trk_check_slot,
    output logic                       wb_free_valid,
    output wb_slot_t                   wb_free_slot,
    output line_addr_t [DEP_PORTS-1:0] wb_dep_line,
    input  logic       [DEP_PORTS-1:0] wb_dep_rd_hit,
    input  trk_idx_t   [DEP_PORTS-1:0] wb_dep_rd_entry,
    input  logic                       rd_done_valid,
    input  trk_idx_t                   rd_done_entry,

    // CMD_DONE SNAPSHOT
    input  logic rcfg_mem_wb_snap,
    output logic mem_rcfg_wb_snap_busy,

    // AXI4 WRITE CHANNELS
    output logic [   MEM_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   MEM_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,

    // STATUS AND ERRORS
    output logic       wb_err_valid,
    output line_addr_t wb_err_line
);

  localparam int unsigned B_DEPTH = 2;
  localparam int unsigned WRITERS = 3;
  localparam int unsigned DONE_PORTS = 2 * SUBARRAYS;

  typedef logic [WB_SLOTS-1:0] slot_vec_t;

  typedef enum logic [1:0] {
    WRITER_ING = 2'd0,
    WRITER_SNP = 2'd1,
    WRITER_BYP = 2'd2
  } writer_e;

  typedef struct packed {
    logic     bad;
    wb_slot_t slot;
  } b_entry_t;

  function automatic wb_slot_t encode_slot(input slot_vec_t onehot);
    encode_slot = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (onehot[i]) begin
        encode_slot |= wb_slot_t'(i);
      end
    end
  endfunction

  function automatic slot_vec_t lowest(input slot_vec_t vec);
    lowest = vec & (~vec + slot_vec_t'(1));
  endfunction

  function automatic slot_vec_t decode_slot(input wb_slot_t slot);
    decode_slot = slot_vec_t'(1) << slot;
  endfunction

  // SLOT TABLE
  slot_vec_t slot_valid_q;  // taken, until B or the data unit's done
  slot_vec_t slot_full_q;  // whole line written
  slot_vec_t slot_joined_q;  // in its line's memory write order
  slot_vec_t slot_issued_q;  // AW loaded
  slot_vec_t slot_tail_q;  // youngest joined write of its line
  slot_vec_t slot_dep_valid_q;  // waits for earlier B
  slot_vec_t slot_rd_dep_valid_q;  // waits for earlier read
  slot_vec_t slot_byp_q;  // bypass piece
  slot_vec_t slot_read_q;  // read by the data unit
  slot_vec_t slot_snap_q;  // joined at the last snapshot, no B yet
  slot_vec_t slot_byp_b_q;  // kept bypass slot done, B to send
  slot_vec_t slot_byp_err_q;
  wb_slot_t slot_dep_q[WB_SLOTS];
  trk_idx_t slot_rd_dep_q[WB_SLOTS];
  line_addr_t [WB_SLOTS-1:0] slot_line_q;
  byp_piece_idx_t slot_piece_q[WB_SLOTS];

  // SLOT RESERVES
  logic writer_slot_valid;
  wb_slot_t writer_slot;
  logic writer_take;

  // WRITER PORT
  logic [WRITERS-1:0] writer_valid;
  logic [WRITERS:0] writer_valid_padded;  // four entries, so a two-bit writer index never reads past the end
  logic [WRITERS-1:0] writer_ready;
  logic open_q;
  writer_e open_writer_q;
  writer_e last_writer_q;
  wb_slot_t line_slot_q;  // slot of the line on the port
  writer_e start_writer;
  logic start_any;
  logic start_open;
  logic beat_valid;
  logic beat_first;
  byp_wb_beat_t beat_in;
  logic alloc_valid;
  logic alloc_join;
  logic fill_valid;

  // BEAT STAGE
  logic stage_valid_q;
  logic stage_first_q;  // beat 0, takes a slot
  writer_e stage_writer_q;
  byp_wb_beat_t stage_q;

  // WRITE ORDER
  logic [DEP_PORTS-1:0] dep_valid;
  wb_slot_t [DEP_PORTS-1:0] dep_slot;
  line_addr_t [DEP_PORTS-1:0] dep_line;
  logic [DEP_PORTS-1:0] dep_found;
  wb_slot_t [DEP_PORTS-1:0] dep_on;
  logic [LANES-1:0] take_valid;
  slot_vec_t joined_onehot;
  slot_vec_t tail_onehot;
  slot_vec_t tail_clear;

  // DATA UNIT PORTS
  logic llc_rd_take;
  logic llc_wr_take;
  logic llc_wr_wait_q;  // victim line refused, writers yield
  logic w_first;  // W read refused last cycle, the data unit yields

  // DONE FREES
  logic [DONE_PORTS-1:0] done_valid;
  llc_data_done_t [DONE_PORTS-1:0] done_all;
  slot_vec_t done_free;
  slot_vec_t done_byp;
  slot_vec_t done_err;
  logic byp_b_pick_any;
  slot_vec_t byp_b_pick;
  wb_slot_t byp_b_pick_slot;
  logic byp_b_send;

  // BYPASS NOTICES
  logic byp_done_valid_q;
  trk_idx_t byp_done_entry_q;
  logic byp_b_valid_q;
  byp_bresp_t byp_b_q;

  // KEPT NOTICES
  logic [1:0] kept_valid_q;
  wb_kept_t kept_q;

  // RELEASE ON B
  logic b_push_ready;
  logic b_pop_valid;
  logic b_pop;
  logic b_byp;
  b_entry_t b_head;
  b_entry_t b_push_data;
  slot_vec_t free_onehot;
  slot_vec_t release_onehot;
  logic err_valid_q;
  line_addr_t err_line_q;

  // AW ISSUE
  slot_vec_t issue_ready;
  slot_vec_t pick_req;
  slot_vec_t pick_grant;
  wb_slot_t pick_idx;
  logic pick_any;
  logic pick_load;
  logic next_valid_q;  // slot picked for the next AW
  slot_vec_t next_grant_q;
  wb_slot_t next_slot_q;
  logic aw_free;
  logic issue;
  logic aw_valid_q;
  wb_slot_t aw_slot_q;
  line_addr_t aw_line_q;

  logic wq_push_ready;

  // SLOT RESERVES
  assign writer_take = beat_valid && beat_first;

  rwz_mem_wb_reserve u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .slot_taken   (slot_valid_q),
      .writer_take  (writer_take),
      .writer_valid (writer_slot_valid),
      .writer_slot  (writer_slot),
      .lane_may_take(pipe_mem_wb_may_take_s3),
      .lane_take    (pipe_mem_wb_take_valid_s3),
      .offer_valid  (mem_pipe_wb_free),
      .offer_slot   (mem_pipe_wb_slot)
  );

  assign mem_ing_wb_slot = writer_slot;

  // WRITER ARBITRATION
  // A writer that took beat 0 keeps the port until its beat 1, so a line is never split across writers
  // and two allocations are always at least two cycles apart. The writer after the last one to start
  // has priority. No line starts while a victim line from the data unit waits for the beat RAMs.
  assign writer_valid = {byp_mem_wb_valid, snp_mem_wb_valid, ing_mem_wb_valid};

  writer_e first_writer;
  writer_e second_writer;

  always_comb begin
    unique case (last_writer_q)
      WRITER_ING: begin
        first_writer  = WRITER_SNP;
        second_writer = WRITER_BYP;
      end
      WRITER_SNP: begin
        first_writer  = WRITER_BYP;
        second_writer = WRITER_ING;
      end
      default: begin
        first_writer  = WRITER_ING;
        second_writer = WRITER_SNP;
      end
    endcase
  end

  assign start_any = (writer_valid != '0);
  assign writer_valid_padded = {1'b0, writer_valid};
  assign start_open = live && writer_slot_valid && !llc_wr_wait_q;

  always_comb begin
    if (writer_valid_padded[first_writer]) begin
      start_writer = first_writer;
    end else if (writer_valid_padded[second_writer]) begin
      start_writer = second_writer;
    end else begin
      start_writer = last_writer_q;
    end
  end

  always_comb begin
    writer_ready = '0;
    if (live && open_q) begin
      writer_ready[open_writer_q] = 1'b1;
    end else if (start_open && start_any) begin
      writer_ready[start_writer] = 1'b1;
    end
  end

  assign mem_ing_wb_ready = writer_ready[WRITER_ING];
  assign mem_snp_wb_ready = writer_ready[WRITER_SNP];
  assign mem_byp_wb_ready = writer_ready[WRITER_BYP];

  always_comb begin
    beat_valid = 1'b0;
    beat_in = '{
        entry: '0,
        piece: '0,
        line: ing_mem_wb.line,
        last: 1'b0,
        llc_keep: ing_mem_wb.llc_keep,
        strb: '1,
        data: ing_mem_wb.data
    };
    if (writer_ready[WRITER_ING] && ing_mem_wb_valid) begin
      beat_valid = 1'b1;
    end
    if (writer_ready[WRITER_SNP] && snp_mem_wb_valid) begin
      beat_valid = 1'b1;
      beat_in.entry = snp_mem_wb.entry;
      beat_in.line = snp_mem_wb.line;
      beat_in.llc_keep = snp_mem_wb.llc_keep;
      beat_in.data = snp_mem_wb.data;
    end
    if (writer_ready[WRITER_BYP] && byp_mem_wb_valid) begin
      beat_valid = 1'b1;
      beat_in = byp_mem_wb;
    end
  end

  assign beat_first = !open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_writer_q <= WRITER_ING;
      last_writer_q <= WRITER_BYP;
    end else begin
      if (beat_valid) begin
        open_q <= !open_q;
      end
      if (beat_valid && beat_first) begin
        open_writer_q <= start_writer;
        last_writer_q <= start_writer;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writer_take) begin
      line_slot_q <= writer_slot;
    end
  end

  // Beats are paired by the open flag, and the writers' last flags are only checked.
  logic unused_last;

  assign unused_last = ing_mem_wb.last ^ snp_mem_wb.last ^ stage_q.last ^ (|ing_mem_wb.entry);

  // BEAT STAGE
  // Every beat is registered before it enters the table, so the writers' valid and payload reach only
  // this register. The write counts as arrived in its handshake cycle. In the stage cycle a read is
  // matched against the staged line, and the slot's waits are computed from registered state, so a read
  // arriving up to the handshake cycle is older and a read from the stage cycle on is younger. A beat
  // that keeps its slot for the slice joins nothing here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q  <= 1'b0;
      stage_first_q  <= 1'b0;
      stage_writer_q <= WRITER_ING;
    end else begin
      stage_valid_q <= beat_valid;
      stage_first_q <= beat_valid && beat_first;
      if (beat_valid) begin
        stage_writer_q <= open_q ? open_writer_q : start_writer;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      stage_q <= beat_in;
    end
  end

  assign alloc_valid = stage_valid_q && stage_first_q;
  assign alloc_join  = alloc_valid && !stage_q.llc_keep;
  assign fill_valid  = stage_valid_q && !stage_first_q;

  // WRITE ORDER
  rwz_mem_wb_order u_order (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alloc_join               (alloc_join),
      .alloc_slot               (line_slot_q),
      .alloc_line               (stage_q.line),
      .pipe_mem_wb_take_valid_s3(pipe_mem_wb_take_valid_s3),
      .pipe_mem_wb_take_s3      (pipe_mem_wb_take_s3),
      .offer_slot               (mem_pipe_wb_slot),
      .pipe_mem_wb_join_valid_s3(pipe_mem_wb_join_valid_s3),
      .pipe_mem_wb_join_s3      (pipe_mem_wb_join_s3),
      .slot_tail                (slot_tail_q),
      .slot_line                (slot_line_q),
      .free_onehot              (free_onehot),
      .dep_valid                (dep_valid),
      .dep_slot                 (dep_slot),
      .dep_line                 (dep_line),
      .dep_found                (dep_found),
      .dep_on                   (dep_on),
      .take_valid               (take_valid),
      .joined_onehot            (joined_onehot),
      .tail_onehot              (tail_onehot),
      .tail_clear               (tail_clear),
      .s3_check_line            (s3_check_line),
      .s3_check_hit             (s3_check_hit),
      .s3_check_slot            (s3_check_slot),
      .trk_check_line           (trk_check_line),
      .trk_check_hit            (trk_check_hit),
      .trk_check_slot           (trk_check_slot)
  );

  assign wb_dep_line = dep_line;

  // BEAT RAMS AND W
  // A victim line is taken only in a cycle with no staged beat, and new lines wait while it is refused.
  // A kept slot with its whole line is read once by the data unit, ahead of W unless W was refused in
  // the cycle before.
  assign mem_llc_wb_wr_ready = live && !stage_valid_q;
  assign llc_wr_take = llc_mem_wb_wr_valid && mem_llc_wb_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llc_wr_wait_q <= 1'b0;
    end else begin
      llc_wr_wait_q <= llc_mem_wb_wr_valid && !mem_llc_wb_wr_ready;
    end
  end

  assign mem_llc_wb_rd_ready = live && !w_first && slot_valid_q[llc_mem_wb_rd_slot] &&
      slot_full_q[llc_mem_wb_rd_slot] && !slot_joined_q[llc_mem_wb_rd_slot] &&
      !slot_read_q[llc_mem_wb_rd_slot];
  assign llc_rd_take = llc_mem_wb_rd_valid && mem_llc_wb_rd_ready;

  rwz_mem_wb_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_wr_valid(stage_valid_q),
      .beat_wr_index(!stage_first_q),
      .beat_wr_slot (line_slot_q),
      .beat_wr_strb (stage_q.strb),
      .beat_wr_data (stage_q.data),
      .line_wr_valid(llc_wr_take),
      .line_wr_slot (llc_mem_wb_wr.slot),
      .line_wr_data (llc_mem_wb_wr.data),
      .w_first      (w_first),
      .line_rd_valid(llc_rd_take),
      .line_rd_slot (llc_mem_wb_rd_slot),
      .line_rd_data (mem_llc_wb_rd_data),
      .line_rd_strb (mem_llc_wb_rd_strb),
      .issue        (issue),
      .issue_slot   (next_slot_q),
      .issue_ready  (wq_push_ready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready)
  );

  // The victim's error flag only matters to the data arrays, which wrote the line as read.
  logic unused_wb_wr_err;

  assign unused_wb_wr_err = llc_mem_wb_wr.err;

  // DONE FREES
  // A kept slot frees at the done of the data op that read it. A bypass slot stays taken until its B has
  // gone to the bypass unit, so its piece is still in the table.
  assign done_valid = {llc_mem_wr_done_valid, llc_mem_rd_done_valid};
  assign done_all = {llc_mem_wr_done, llc_mem_rd_done};

  always_comb begin
    done_free = '0;
    done_byp  = '0;
    done_err  = '0;
    for (int port = 0; port < DONE_PORTS; port++) begin
      if (done_valid[port] && ((done_all[port].kind == LLC_OP_WRITE) ||
                               (done_all[port].kind == LLC_OP_MERGE))) begin
        if (slot_byp_q[done_all[port].slot]) begin
          done_byp |= decode_slot(done_all[port].slot);
          if (done_all[port].err) begin
            done_err |= decode_slot(done_all[port].slot);
          end
        end else begin
          done_free |= decode_slot(done_all[port].slot);
        end
      end
    end
  end

  // Only a done's kind, slot and error flag matter to the buffer.
  logic unused_done;

  always_comb begin
    unused_done = 1'b0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      unused_done ^= ^{llc_mem_rd_done[sub].pool, llc_mem_rd_done[sub].entry, llc_mem_rd_done[sub].line,
          llc_mem_wr_done[sub].pool, llc_mem_wr_done[sub].entry, llc_mem_wr_done[sub].line};
    end
  end

  // A B from memory goes first, and a done B waits in its slot.
  assign byp_b_pick = lowest(slot_byp_b_q);
  assign byp_b_pick_any = (slot_byp_b_q != '0);
  assign byp_b_pick_slot = encode_slot(byp_b_pick);
  assign byp_b_send = byp_b_pick_any && !(b_pop && b_byp);

  // BYPASS NOTICES
  // A piece is done for the tracker once its second beat is in the buffer.
  assign b_byp = slot_byp_q[b_head.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_done_valid_q <= 1'b0;
      byp_b_valid_q <= 1'b0;
    end else begin
      byp_done_valid_q <= fill_valid && (stage_writer_q == WRITER_BYP);
      byp_b_valid_q <= (b_pop && b_byp) || byp_b_send;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid && (stage_writer_q == WRITER_BYP)) begin
      byp_done_entry_q <= stage_q.entry;
    end
    if (b_pop && b_byp) begin
      byp_b_q <= '{piece: slot_piece_q[b_head.slot], err: b_head.bad};
    end else if (byp_b_send) begin
      byp_b_q <= '{piece: slot_piece_q[byp_b_pick_slot], err: slot_byp_err_q[byp_b_pick_slot]};
    end
  end

  assign mem_trk_byp_wr_done_valid = byp_done_valid_q;
  assign mem_trk_byp_wr_done_entry = byp_done_entry_q;
  assign mem_byp_b_valid = byp_b_valid_q;
  assign mem_byp_b = byp_b_q;

  // KEPT NOTICES
  // Snoop and bypass lines kept for the slice name their entry once both beats are in.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q <= '0;
    end else begin
      kept_valid_q <= {
        fill_valid && stage_q.llc_keep && (stage_writer_q == WRITER_BYP),
        fill_valid && stage_q.llc_keep && (stage_writer_q == WRITER_SNP)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      kept_q <= '{entry: stage_q.entry, slot: line_slot_q};
    end
  end

  assign mem_trk_wb_kept_valid = kept_valid_q;
  assign mem_trk_wb_kept = {kept_q, kept_q};

  // SLOT STATE
  assign release_onehot = free_onehot | done_free | (byp_b_send ? byp_b_pick : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_full_q <= '0;
      slot_joined_q <= '0;
      slot_issued_q <= '0;
      slot_tail_q <= '0;
      slot_dep_valid_q <= '0;
      slot_rd_dep_valid_q <= '0;
      slot_byp_q <= '0;
      slot_read_q <= '0;
      slot_snap_q <= '0;
      slot_byp_b_q <= '0;
      slot_byp_err_q <= '0;
    end else begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        if (b_pop && (slot_dep_q[i] == b_head.slot)) begin
          slot_dep_valid_q[i] <= 1'b0;
        end
        if (rd_done_valid && (slot_rd_dep_q[i] == rd_done_entry)) begin
          slot_rd_dep_valid_q[i] <= 1'b0;
        end
      end

      // releases
      slot_valid_q <= slot_valid_q & ~release_onehot;
      slot_full_q <= slot_full_q & ~release_onehot;
      slot_issued_q <= slot_issued_q & ~free_onehot;
      slot_read_q <= slot_read_q & ~release_onehot;
      slot_byp_b_q <= (slot_byp_b_q & ~(byp_b_send ? byp_b_pick : '0)) | done_byp;
      slot_byp_err_q <= (slot_byp_err_q & ~done_byp) | done_err;

      // takes
      if (writer_take) begin
        slot_valid_q[writer_slot] <= 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (pipe_mem_wb_take_valid_s3[lane]) begin
          slot_valid_q[mem_pipe_wb_slot[lane]] <= 1'b1;
        end
      end

      // joins
      slot_tail_q   <= (slot_tail_q & ~tail_clear & ~free_onehot) | tail_onehot;
      slot_joined_q <= (slot_joined_q & ~free_onehot) | joined_onehot;
      for (int port = 0; port < DEP_PORTS; port++) begin
        if (dep_valid[port]) begin
          slot_dep_valid_q[dep_slot[port]] <= dep_found[port];
          slot_rd_dep_valid_q[dep_slot[port]] <= wb_dep_rd_hit[port];
        end
      end
      if (rcfg_mem_wb_snap) begin
        slot_snap_q <= (slot_joined_q | joined_onehot) & ~free_onehot;
      end else begin
        slot_snap_q <= slot_snap_q & ~free_onehot;
      end

      if (alloc_valid) begin
        slot_byp_q[line_slot_q] <= (stage_writer_q == WRITER_BYP);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (take_valid[lane]) begin
          slot_byp_q[dep_slot[lane+1]] <= 1'b0;
        end
      end
      if (fill_valid) begin
        slot_full_q[line_slot_q] <= 1'b1;
      end
      if (llc_wr_take) begin
        slot_full_q[llc_mem_wb_wr.slot] <= 1'b1;
      end
      if (llc_rd_take) begin
        slot_read_q[llc_mem_wb_rd_slot] <= 1'b1;
      end
      if (issue) begin
        slot_issued_q[next_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      slot_line_q[line_slot_q]  <= stage_q.line;
      slot_piece_q[line_slot_q] <= stage_q.piece;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (take_valid[lane]) begin
        slot_line_q[dep_slot[lane+1]] <= dep_line[lane+1];
      end
    end
    for (int port = 0; port < DEP_PORTS; port++) begin
      if (dep_valid[port]) begin
        slot_dep_q[dep_slot[port]] <= dep_on[port];
        slot_rd_dep_q[dep_slot[port]] <= wb_dep_rd_entry[port];
      end
    end
  end

  assign mem_rcfg_wb_snap_busy = (slot_snap_q != '0);

  // AW ISSUE
  // The next slot is picked a cycle ahead and held in a register, so the round-robin pick reaches only
  // that register and not the AW line mux. A picked slot stays ready until it issues, because nothing
  // else clears a ready bit, and the slot on hold is left out of the next pick.
  assign issue_ready = slot_full_q & slot_joined_q & ~slot_issued_q & ~slot_dep_valid_q & ~slot_rd_dep_valid_q;
  assign pick_req = issue_ready & ~next_grant_q;
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign issue = next_valid_q && aw_free && wq_push_ready;
  assign pick_load = !next_valid_q || issue;

  rwz_group_rr_arb #(
      .N         (WB_SLOTS),
      .GROUP_SIZE(8)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_req),
      .advance    (pick_load),
      .grant      (pick_grant),
      .grant_idx  (pick_idx),
      .grant_valid(pick_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_grant_q <= '0;
      next_slot_q  <= '0;
    end else if (pick_load) begin
      next_valid_q <= pick_any;
      next_grant_q <= pick_grant;
      next_slot_q  <= pick_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_slot_q <= next_slot_q;
      aw_line_q <= slot_line_q[next_slot_q];
    end
  end

  assign m_axi_awid = MEM_ID_W'(aw_slot_q);
  assign m_axi_awaddr = {aw_line_q, LINE_OFFSET_W'(0)};
  assign m_axi_awlen = AXI_LEN_W'(BEATS_PER_LINE - 1);
  assign m_axi_awsize = AXI_SIZE_W'($clog2(AXI_STRB_W));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid_q;

  // B RESPONSES
  assign b_push_data = '{bad: (m_axi_bresp != AXI_RESP_OKAY), slot: m_axi_bid[WB_SLOT_W-1:0]};
  assign m_axi_bready = live && b_push_ready;
  assign b_pop = b_pop_valid;
  assign wb_free_valid = b_pop;
  assign wb_free_slot = b_head.slot;
  assign free_onehot = b_pop ? decode_slot(b_head.slot) : '0;

  // occupancy not needed
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_bvalid && live),
      .push_ready(b_push_ready),
      .push_data (b_push_data),
      .pop_valid (b_pop_valid),
      .pop_ready (b_pop),
      .pop_data  (b_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE ERRORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= b_pop && b_head.bad;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop && b_head.bad) begin
      err_line_q <= slot_line_q[b_head.slot];
    end
  end

  assign wb_err_valid = err_valid_q;
  assign wb_err_line  = err_line_q;

endmodule
