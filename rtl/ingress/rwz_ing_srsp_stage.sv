// Snoop-response staging of one core.
module rwz_ing_srsp_stage
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CORE PORT
    input  logic       core_srsp_take,  // SRSP handshake
    input  core_srsp_t core_srsp,
    output logic       srsp_room,

    // BANK OFFER
    output logic       head_valid,  // whole answer at head
    output core_srsp_t head,
    input  logic       head_taken,

    // PROTOCOL ERRORS
    output logic     err_valid,
    output snp_tag_t err_tag
);

  localparam int unsigned SRSP_DEPTH = 2;

  logic       second_q;  // data beat 1 next
  srsp_kind_e first_kind_q;
  snp_tag_t   first_tag_q;
  logic       first_dirty_q;
  logic       kind_known;
  logic       kind_data;
  core_srsp_t staged;
  logic       queue_head_valid;

  // the port takes its ready from the registered room alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic       queue_room_next;
  logic       queue_any_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign kind_known = (core_srsp.kind <= SRSP_RELEASE_PENDING);
  assign kind_data  = (core_srsp.kind == SRSP_DATA_SHARED) || (core_srsp.kind == SRSP_DATA_INVALID);

  // FRAMING
  // The kind of the first beat sets the length of the answer. Beat 1 is staged under the first
  // beat's kind, tag and dirty flag, so the snoop engine always sees a well-formed answer.
  always_comb begin
    staged = core_srsp;
    err_valid = 1'b0;
    err_tag = core_srsp.tag;
    if (second_q) begin
      staged.kind = first_kind_q;
      staged.tag = first_tag_q;
      staged.dirty = first_dirty_q;
      staged.last = 1'b1;
      err_valid    = core_srsp_take &&
          ((core_srsp.kind != first_kind_q) || (core_srsp.tag != first_tag_q) || !core_srsp.last);
      err_tag = first_tag_q;
    end else begin
      staged.kind = kind_known ? core_srsp.kind : SRSP_NO_COPY;
      staged.last = !kind_data;
      err_valid   = core_srsp_take && (!kind_known || (core_srsp.last == kind_data));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (core_srsp_take) begin
      second_q <= !second_q && kind_data;
    end
  end

  always_ff @(posedge clk) begin
    if (core_srsp_take && !second_q) begin
      first_kind_q  <= core_srsp.kind;
      first_tag_q   <= core_srsp.tag;
      first_dirty_q <= core_srsp.dirty;
    end
  end

  // STAGING QUEUE
  // entries behind head unused
  /* verilator lint_off PINCONNECTEMPTY */
  rwz_shift_queue #(
      .WIDTH($bits(core_srsp_t)),
      .DEPTH(SRSP_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (core_srsp_take),
      .push_data (staged),
      .pop       (head_taken),
      .room      (srsp_room),
      .room_next (queue_room_next),
      .any_next  (queue_any_next),
      .head_valid(queue_head_valid),
      .head      (head),
      .held      (),
      .items     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // with two entries, no room means both beats of a data answer are in
  assign head_valid = queue_head_valid && (head.last || !srsp_room);

endmodule
