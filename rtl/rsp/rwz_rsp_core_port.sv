// RSP port of one core.
module rwz_rsp_core_port
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TRACKER RESPONSES
    output logic                     trk_ready,        // buffer free for a response
    input  logic                     trk_load,
    input  logic        [BANK_W-1:0] trk_load_bank,
    input  trk_idx_t                 trk_load_entry,
    input  rsp_opcode_e              trk_load_opcode,
    input  req_id_t                  trk_load_id,
    input  logic                     trk_load_err,
    input  logic                     line_write,       // line data for the buffer
    input  line_data_t               line_write_data,

    // RELCOMP
    input logic [NUM_BANKS-1:0][1:0] relcomp_push,
    input rel_id_t [NUM_BANKS-1:0][1:0] relcomp_push_id,
    input logic rel_accept,  // release header taken
    output logic relcomp_space,  // release room, registered
    output logic rel_over,  // limit broken, registered

    // DONE REPORT
    output logic                  done_pending,
    output logic     [BANK_W-1:0] done_bank,
    output trk_idx_t              done_entry,
    input  logic                  done_taken,

    // CORE PORT
    output logic      rsp_valid,
    output core_rsp_t rsp,
    input  logic      rsp_ready
);

  localparam int unsigned REL_CNT_W = $clog2(CORE_MAX_RELS + 1);

  // BUFFER STATE
  logic buffer_valid_q;
  rsp_opcode_e opcode_q;
  req_id_t id_q;
  logic err_q;
  logic two_beats_q;
  logic from_trk_q;
  logic [BANK_W-1:0] bank_q;
  trk_idx_t entry_q;
  logic beat_index_q;
  logic data_valid_q;
  line_data_t data_q;

  logic done_pending_q;
  logic [BANK_W-1:0] done_bank_q;
  trk_idx_t done_entry_q;

  logic relcomp_turn_q;  // RelComp before next response
  logic [BANK_W-1:0] relcomp_bank_q;  // preferred RelComp queue

  logic buffer_free;
  logic relcomp_load;
  logic relcomp_sel;
  logic [NUM_BANKS-1:0] relcomp_pending;
  rel_id_t [NUM_BANKS-1:0] relcomp_id;
  logic [NUM_BANKS-1:0] relcomp_pop;
  logic [NUM_BANKS-1:0][REL_CNT_W-1:0] relcomp_count;
  logic [NUM_BANKS-1:0][REL_CNT_W-1:0] relcomp_count_next;
  logic rsp_last;
  logic rsp_fire;
  line_data_t line;

  // RELCOMP QUEUES
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_relcomp
    rwz_rsp_relcomp_queue #(
        .DEPTH(CORE_MAX_RELS)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (relcomp_push[b]),
        .push_id   (relcomp_push_id[b]),
        .pop       (relcomp_pop[b]),
        .pending   (relcomp_pending[b]),
        .head_id   (relcomp_id[b]),
        .count     (relcomp_count[b]),
        .count_next(relcomp_count_next[b])
    );

    assign relcomp_pop[b] = relcomp_load && (relcomp_sel == 1'(b));
  end

  // RELEASE ACCOUNTING
  // Releases taken by ingress and not yet looked up are reserved in both queues, because their bank
  // is not known here. Ingress takes a new release only while every queue can hold all reserved
  // releases and one more, so no RelComp is ever refused, whatever the core sends. A core within the
  // four-release limit always finds that space, and one beyond it is held and logged.
  logic [REL_CNT_W-1:0] reserved_q;
  logic [REL_CNT_W-1:0] reserved_next;
  logic [REL_CNT_W-1:0] lookups;
  logic                 relcomp_in_buffer_q;
  logic                 relcomp_delivered;
  logic [REL_CNT_W+1:0] outstanding;

  always_comb begin
    lookups = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lookups = lookups + REL_CNT_W'(relcomp_push[b][0]) + REL_CNT_W'(relcomp_push[b][1]);
    end
  end

  assign reserved_next = reserved_q + REL_CNT_W'(rel_accept) - lookups;
  assign relcomp_delivered = rsp_fire && !from_trk_q;

  // releases the core still counts: reserved, queued, or in the buffer and not yet taken
  always_comb begin
    outstanding = (REL_CNT_W + 2)'(reserved_q) + (REL_CNT_W + 2)'(relcomp_in_buffer_q) -
        (REL_CNT_W + 2)'(relcomp_delivered);
    for (int b = 0; b < NUM_BANKS; b++) begin
      outstanding = outstanding + (REL_CNT_W + 2)'(relcomp_count[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q          <= '0;
      relcomp_in_buffer_q <= 1'b0;
      relcomp_space       <= 1'b0;
      rel_over            <= 1'b0;
    end else begin
      reserved_q <= reserved_next;
      if (relcomp_load) begin
        relcomp_in_buffer_q <= 1'b1;
      end else if (relcomp_delivered) begin
        relcomp_in_buffer_q <= 1'b0;
      end
      relcomp_space <= ((REL_CNT_W + 1)'(relcomp_count_next[0]) + (REL_CNT_W + 1)'(reserved_next) <
                        (REL_CNT_W + 1)'(CORE_MAX_RELS)) &&
                       ((REL_CNT_W + 1)'(relcomp_count_next[1]) + (REL_CNT_W + 1)'(reserved_next) <
                        (REL_CNT_W + 1)'(CORE_MAX_RELS));
      rel_over <= rel_accept && (outstanding >= (REL_CNT_W + 2)'(CORE_MAX_RELS));
    end
  end

  // BUFFER ARBITRATION
  // Tracker responses are offered only while no RelComp holds the turn, so the two never meet.
  // A tracker response loaded while a RelComp waits gives the turn to RelComps, and the turn is kept
  // until every queued RelComp has gone. So each RelComp waits for at most the response in the
  // buffer and one more, also when several are queued, and the queues drain faster than a core
  // can release.
  // The buffer is free once its last beat has left, while the done report may still wait.
  assign buffer_free = !buffer_valid_q;
  assign trk_ready = buffer_free && !(relcomp_turn_q && (relcomp_pending != '0));
  assign relcomp_load = buffer_free && !trk_load && (relcomp_pending != '0);
  assign relcomp_sel = relcomp_pending[1] && (!relcomp_pending[0] || relcomp_bank_q[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relcomp_turn_q <= 1'b0;
      relcomp_bank_q <= '0;
    end else begin
      if (trk_load && (relcomp_pending != '0)) begin
        relcomp_turn_q <= 1'b1;
      end else if (relcomp_pending == '0) begin
        relcomp_turn_q <= 1'b0;
      end
      if (relcomp_load) begin
        relcomp_bank_q <= !relcomp_sel;
      end
    end
  end

  // BUFFER
  // A tracker response starts only when the done report of the one before has been taken, so
  // reports never queue. The report only clears while the response waits, so valid is held.
  // Beat 0 leaves straight from the line-data read in the cycle the line arrives, and from the
  // buffer after that.
  assign rsp_last = !two_beats_q || beat_index_q;
  assign rsp_valid = buffer_valid_q && (!two_beats_q || data_valid_q || line_write) &&
      !(from_trk_q && done_pending_q);
  assign rsp_fire = rsp_valid && rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= 1'b0;
      beat_index_q   <= 1'b0;
      data_valid_q   <= 1'b0;
    end else begin
      if (trk_load || relcomp_load) begin
        buffer_valid_q <= 1'b1;
        beat_index_q   <= 1'b0;
        data_valid_q   <= 1'b0;
      end else if (rsp_fire) begin
        if (rsp_last) begin
          buffer_valid_q <= 1'b0;
        end else begin
          beat_index_q <= 1'b1;
        end
      end
      if (line_write) begin
        data_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_load) begin
      opcode_q    <= trk_load_opcode;
      id_q        <= trk_load_id;
      err_q       <= trk_load_err;
      two_beats_q <= (trk_load_opcode == RSP_DATA_E) || (trk_load_opcode == RSP_DATA_S);
      from_trk_q  <= 1'b1;
      bank_q      <= trk_load_bank;
      entry_q     <= trk_load_entry;
    end else if (relcomp_load) begin
      opcode_q    <= RSP_REL_COMP;
      id_q        <= req_id_t'(relcomp_id[relcomp_sel]);
      err_q       <= 1'b0;
      two_beats_q <= 1'b0;
      from_trk_q  <= 1'b0;
    end
    if (line_write) begin
      data_q <= line_write_data;
    end
  end

  assign rsp.opcode = opcode_q;
  assign rsp.id = id_q;
  assign rsp.err = err_q;
  assign rsp.last = rsp_last;
  assign line = data_valid_q ? data_q : line_write_data;
  assign rsp.data = two_beats_q ? line[beat_index_q] : '0;

  // DONE REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q <= 1'b0;
    end else if (rsp_fire && rsp_last && from_trk_q) begin
      done_pending_q <= 1'b1;
    end else if (done_taken) begin
      done_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_fire && rsp_last && from_trk_q) begin
      done_bank_q  <= bank_q;
      done_entry_q <= entry_q;
    end
  end

  assign done_pending = done_pending_q;
  assign done_bank = done_bank_q;
  assign done_entry = done_entry_q;

endmodule
