// Release staging of one core.
module rwz_ing_rel_stage
  import rwz_pkg::*;
#(
    parameter core_idx_t CORE = '0
) (
    input logic clk,
    input logic rst_n,

    // CORE PORT
    input  logic      core_rel_take,  // REL handshake
    input  core_rel_t core_rel,
    output logic      rel_room,
    output logic      rel_mid,        // WriteBack beat 1 next

    // WRITEBACK BUFFER WRITER
    output logic     wb_valid,
    output wb_beat_t wb_beat,
    input  logic     wb_taken,
    input  logic     wb_landed,      // beat 1 sent to buffer
    input  logic     wb_slot_valid,  // beat 0 sent to buffer
    input  wb_slot_t wb_slot,

    // STAGE A OFFER
    output logic     rel_valid,
    output ing_rel_t rel,
    input  logic     rel_taken,

    output logic [BANK_W-1:0] bank,

    // PROTOCOL ERRORS
    output logic       err_valid,
    output line_addr_t err_line
);

  typedef enum logic [2:0] {
    REL_EMPTY  = 3'd0,
    REL_BEAT1  = 3'd1,
    REL_WRITE0 = 3'd2,
    REL_WRITE1 = 3'd3,
    REL_OFFER  = 3'd4,
    REL_LAND   = 3'd5
  } rel_state_e;

  rel_state_e  state_q;
  rel_state_e  state_d;
  rel_opcode_e opcode_q;
  rel_id_t     id_q;
  line_addr_t  line_q;
  beat_t       beat0_q;
  beat_t       beat1_q;
  wb_slot_t    slot_q;
  logic        take_first;
  logic        take_second;

  assign take_first = core_rel_take && (state_q == REL_EMPTY);
  assign take_second = core_rel_take && (state_q == REL_BEAT1);

  assign rel_room = (state_q == REL_EMPTY) || (state_q == REL_BEAT1);
  assign rel_mid = (state_q == REL_BEAT1);
  assign bank = line_q[LINE_BANK_LSB+:BANK_W];

  // STATE
  always_comb begin
    state_d = state_q;
    case (state_q)
      REL_EMPTY: begin
        if (take_first) begin
          state_d = (core_rel.opcode == REL_WRITE_BACK) ? REL_BEAT1 : REL_OFFER;
        end
      end
      REL_BEAT1: begin
        if (take_second) begin
          state_d = REL_WRITE0;
        end
      end
      REL_WRITE0: begin
        if (wb_taken) begin
          state_d = REL_WRITE1;
        end
      end
      REL_WRITE1: begin
        if (wb_taken) begin
          state_d = REL_LAND;
        end
      end
      // the release goes to stage A only once its data sits in the writeback buffer
      REL_LAND: begin
        if (wb_landed) begin
          state_d = REL_OFFER;
        end
      end
      REL_OFFER: begin
        if (rel_taken) begin
          state_d = REL_EMPTY;
        end
      end
      default: state_d = REL_EMPTY;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REL_EMPTY;
    end else begin
      state_q <= state_d;
    end
  end

  // HEADER AND DATA
  always_ff @(posedge clk) begin
    if (take_first) begin
      opcode_q <= core_rel.opcode;
      id_q     <= core_rel.id;
      line_q   <= core_rel.addr;
      beat0_q  <= core_rel.data;
    end
    if (take_second) begin
      beat1_q <= core_rel.data;
    end
    if (wb_slot_valid) begin
      slot_q <= wb_slot;
    end
  end

  // OUTPUTS
  assign wb_valid = (state_q == REL_WRITE0) || (state_q == REL_WRITE1);
  assign wb_beat = '{
          line: line_q,
          entry: '0,
          llc_keep: 1'b1,
          last: (state_q == REL_WRITE1),
          data: (state_q == REL_WRITE1) ? beat1_q : beat0_q
      };

  assign rel_valid = (state_q == REL_OFFER);
  // The slot of a WriteBack waits unjoined until its release's lookup decides where the line goes.
  assign rel = '{core: CORE, opcode: opcode_q, id: id_q, line: line_q, slot: slot_q};

  // PROTOCOL CHECKS
  // The opcode of the first transfer sets the length of the message, so a bad last flag or a
  // second beat with another header is logged and the release completes under its first header.
  always_comb begin
    err_valid = 1'b0;
    err_line  = line_q;
    if (take_first) begin
      err_valid = (core_rel.opcode == REL_WRITE_BACK) ? core_rel.last : !core_rel.last;
      err_line  = core_rel.addr;
    end else if (take_second) begin
      err_valid = (core_rel.opcode != REL_WRITE_BACK) || (core_rel.id != id_q) ||
          (core_rel.addr != line_q) || !core_rel.last;
    end
  end

endmodule
