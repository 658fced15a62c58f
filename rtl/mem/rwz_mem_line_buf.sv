// Line-data buffer of one bank.
module rwz_mem_line_buf
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,   // live after first edge

    // AXI4 READ DATA
    input  logic [  MEM_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // FILL TAP
    output logic        mem_llc_r_valid,
    output llc_r_beat_t mem_llc_r,
    input  logic        llc_mem_r_ready,

    // SLOT ACCESS
    input  logic        llc_mem_ldb_valid,
    input  llc_ldb_wr_t llc_mem_ldb,
    output logic        mem_llc_ldb_ready,
    input  logic        snp_mem_ldb_valid,
    input  ldb_wr_t     snp_mem_ldb,
    input  logic        rtr_mem_ldb_rd_valid,
    input  trk_idx_t    rtr_mem_ldb_rd_entry,
    output line_data_t  mem_rtr_ldb_rdata,

    // BYPASS READS
    input  logic        rd_arrive_valid,
    input  mem_rd_req_t rd_arrive,
    input  logic        hit_arrive_valid,  // bypass read served by the slice
    input  mem_rd_req_t hit_arrive,
    output logic        mem_byp_r_valid,
    output byp_rbeat_t  mem_byp_r,

    // COMPLETION
    output logic         rd_done_valid,
    output mem_rd_done_t rd_done,
    output logic         rd_done_mem     // from R, not from the slice
);

  localparam int unsigned R_DEPTH = 2;

  typedef struct packed {
    trk_idx_t entry;
    logic     last;
    logic     bad;
    beat_t    data;
  } r_entry_t;

  r_entry_t r_push_data;
  r_entry_t r_head;
  logic r_push_ready;
  logic r_pop_valid;
  logic r_pop;
  trk_vec_t err_q;  // earlier beat failed
  trk_vec_t byp_q;  // bypass piece read
  byp_piece_idx_t piece_q[TRK_ENTRIES];
  logic r_byp;
  logic byp_r_valid_q;
  byp_rbeat_t byp_r_q;
  logic done_valid_q;
  trk_idx_t done_entry_q;
  logic done_err_q;
  logic r_clash;
  logic r_go;
  logic r_coherent;
  trk_vec_t hit_q;  // bypass read waits for its line from the slice
  logic hit_arrive_q;
  mem_rd_req_t hit_arrive_req_q;
  logic ldb_hit;
  logic ldb_take;
  logic ldb_hit_take;
  logic ldb_wait_q;  // slice line refused, R yields
  logic hit_second_q;  // beat 1 of a slice line to the bypass unit
  beat_t hit_beat_q;
  logic hit_err_q;
  byp_piece_idx_t hit_piece_q;
  logic done_mem_q;
  logic [BEATS_PER_LINE-1:0] ram_wr_en;
  trk_idx_t [BEATS_PER_LINE-1:0] ram_wr_entry;
  beat_t [BEATS_PER_LINE-1:0] ram_wr_data;

  // R INPUT
  // Beats are staged so that rready comes from flops and a snoop write can take a RAM port.
  assign r_push_data = '{
          entry: m_axi_rid[TRK_W-1:0],
          last: m_axi_rlast,
          bad: (m_axi_rresp != AXI_RESP_OKAY),
          data: m_axi_rdata
      };

  // occupancy not needed
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid && live),
      .push_ready(r_push_ready),
      .push_data (r_push_data),
      .pop_valid (r_pop_valid),
      .pop_ready (r_pop),
      .pop_data  (r_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_rready = live && r_push_ready;

  if (MEM_ID_W > TRK_W) begin : g_rid_high
    logic unused_rid_high;
    assign unused_rid_high = ^m_axi_rid[MEM_ID_W-1:TRK_W];
  end

  // BYPASS READS
  // Beats of a bypass piece go to the bypass unit, which has reserved room for them, and skip the slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_q <= '0;
    end else if (rd_arrive_valid) begin
      byp_q[rd_arrive.entry] <= rd_arrive.byp;
    end
  end

  // A bypass read that hit in the slice is registered first, because its S3 valid is late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_arrive_q <= 1'b0;
      hit_q <= '0;
    end else begin
      hit_arrive_q <= hit_arrive_valid;
      if (ldb_hit_take) begin
        hit_q[llc_mem_ldb.entry] <= 1'b0;
      end
      if (hit_arrive_q) begin
        hit_q[hit_arrive_req_q.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    hit_arrive_req_q <= hit_arrive;
    if (rd_arrive_valid) begin
      piece_q[rd_arrive.entry] <= rd_arrive.piece;
    end
    if (hit_arrive_q) begin
      piece_q[hit_arrive_req_q.entry] <= hit_arrive_req_q.piece;
    end
  end

  // Only the entry and piece of a slice read are kept.
  logic unused_hit_arrive;

  assign unused_hit_arrive = ^{hit_arrive_req_q.line, hit_arrive_req_q.byp, hit_arrive_req_q.llc_hit};

  assign r_byp = byp_q[r_head.entry];

  // line held by read queue
  logic unused_arrive_line;

  assign unused_arrive_line = ^{rd_arrive.line, rd_arrive.llc_hit};

  // A line from the slice leaves as two beats in consecutive cycles, and R beats of bypass reads wait
  // meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_r_valid_q <= 1'b0;
      hit_second_q  <= 1'b0;
    end else begin
      byp_r_valid_q <= (r_pop && r_byp) || ldb_hit_take || hit_second_q;
      hit_second_q  <= ldb_hit_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ldb_hit_take) begin
      byp_r_q <= '{
          piece: piece_q[llc_mem_ldb.entry],
          beat: 1'b0,
          err: llc_mem_ldb.err,
          data: llc_mem_ldb.data[0]
      };
      hit_beat_q <= llc_mem_ldb.data[1];
      hit_err_q <= llc_mem_ldb.err;
      hit_piece_q <= piece_q[llc_mem_ldb.entry];
    end else if (hit_second_q) begin
      byp_r_q <= '{piece: hit_piece_q, beat: 1'b1, err: hit_err_q, data: hit_beat_q};
    end else if (r_pop && r_byp) begin
      byp_r_q <= '{
          piece: piece_q[r_head.entry],
          beat: r_head.last,
          err: r_head.bad || (r_head.last && err_q[r_head.entry]),
          data: r_head.data
      };
    end
  end

  assign mem_byp_r_valid = byp_r_valid_q;
  assign mem_byp_r = byp_r_q;

  // SLOT WRITE
  // Each beat has its own RAM, so the router reads a whole line in one cycle and R data and snoop
  // data write in parallel unless they carry the same beat. The snoop write always goes first. A line
  // from the slice takes both RAMs in a cycle with no snoop beat and no R beat, and R yields for a cycle
  // after the line was refused, so neither side waits long. A line for a bypass read goes to the bypass
  // unit instead. Its ready does not look up whether the line is for a bypass read, because the tracker
  // takes the handshake as the slot write of a hit line.
  assign r_go = r_pop_valid && !ldb_wait_q;
  assign r_clash = snp_mem_ldb_valid && !r_byp && (snp_mem_ldb.beat == r_head.last);
  assign r_coherent = r_go && !r_byp && !r_clash;
  assign r_pop = r_byp ? (r_go && !hit_second_q) : (r_coherent && llc_mem_r_ready);

  assign ldb_hit = hit_q[llc_mem_ldb.entry];
  assign mem_llc_ldb_ready = live && (!r_pop_valid || ldb_wait_q) && !hit_second_q && !snp_mem_ldb_valid;
  assign ldb_take = llc_mem_ldb_valid && mem_llc_ldb_ready;
  assign ldb_hit_take = ldb_take && ldb_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldb_wait_q <= 1'b0;
    end else begin
      ldb_wait_q <= llc_mem_ldb_valid && !mem_llc_ldb_ready;
    end
  end

  // FILL TAP
  // Every coherent R beat passes the slice on its way into the slot, and waits there for its ready.
  assign mem_llc_r_valid = r_coherent;
  assign mem_llc_r = '{
          entry: r_head.entry,
          beat: r_head.last,
          err: r_head.bad || (r_head.last && err_q[r_head.entry]),
          data: r_head.data
      };

  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_beat
    logic snp_write;
    logic ldb_write;

    assign snp_write = snp_mem_ldb_valid && (snp_mem_ldb.beat == 1'(beat));
    assign ldb_write = ldb_take && !ldb_hit;
    assign ram_wr_en[beat] = snp_write || ldb_write || (r_pop && !r_byp && (r_head.last == 1'(beat)));
    assign ram_wr_entry[beat] = snp_write ? snp_mem_ldb.entry : ldb_write ? llc_mem_ldb.entry : r_head.entry;
    assign ram_wr_data[beat] = snp_write ? snp_mem_ldb.data : ldb_write ? llc_mem_ldb.data[beat] : r_head.data;

    rwz_ram_1r1w #(
        .DEPTH(TRK_ENTRIES),
        .WIDTH(BEAT_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rtr_mem_ldb_rd_valid),
        .rd_addr(rtr_mem_ldb_rd_entry),
        .rd_data(mem_rtr_ldb_rdata[beat]),
        .wr_en  (ram_wr_en[beat]),
        .wr_addr(ram_wr_entry[beat]),
        .wr_data(ram_wr_data[beat]),
        .wr_mask('1)
    );
  end

  // READ COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      if (r_pop && !r_head.last) begin
        err_q[r_head.entry] <= r_head.bad;
      end
      done_valid_q <= (r_pop && r_head.last) || ldb_hit_take;
    end
  end

  // R never pops in the cycle a slice line is taken, so the two dones never meet.
  always_ff @(posedge clk) begin
    if (ldb_hit_take) begin
      done_entry_q <= llc_mem_ldb.entry;
      done_err_q   <= llc_mem_ldb.err;
      done_mem_q   <= 1'b0;
    end else if (r_pop && r_head.last) begin
      done_entry_q <= r_head.entry;
      done_err_q   <= err_q[r_head.entry] || r_head.bad;
      done_mem_q   <= 1'b1;
    end
  end

  assign rd_done_valid = done_valid_q;
  assign rd_done = '{entry: done_entry_q, err: done_err_q};
  assign rd_done_mem = done_mem_q;

endmodule
