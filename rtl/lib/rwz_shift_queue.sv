// Shift-register queue with its head in entry zero.
module rwz_shift_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push,
    input  logic [WIDTH-1:0]            push_data,
    input  logic                        pop,
    output logic                        room,
    output logic                        room_next,   // room in the next cycle
    output logic                        any_next,    // entry held next cycle
    output logic                        head_valid,
    output logic [WIDTH-1:0]            head,
    output logic [DEPTH-1:0]            held,        // thermometer code, head first
    output logic [DEPTH-1:0][WIDTH-1:0] items
);

  logic [DEPTH-1:0][WIDTH-1:0] data_q;
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] valid_shifted;
  logic [DEPTH-1:0] insert_slot;
  logic [DEPTH-1:0] valid_d;

  assign room = !valid_q[DEPTH-1];
  assign room_next = !valid_d[DEPTH-1];
  assign any_next = valid_d[0];
  assign head_valid = valid_q[0];
  assign head = data_q[0];
  assign held = valid_q;
  assign items = data_q;

  // OCCUPANCY
  // valid_q is a thermometer code: entries 0 to count-1 are occupied
  assign valid_shifted = pop ? (valid_q >> 1) : valid_q;
  assign insert_slot = ~valid_shifted & {valid_shifted[DEPTH-2:0], 1'b1};
  assign valid_d = push ? (valid_shifted | insert_slot) : valid_shifted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (push || pop) begin
      valid_q <= valid_d;
    end
  end

  // STORAGE
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic load;
    logic [WIDTH-1:0] next;

    if (i == DEPTH - 1) begin : g_last
      assign next = push_data;
    end else begin : g_inner
      assign next = (push && insert_slot[i]) ? push_data : data_q[i+1];
    end

    assign load = (push && insert_slot[i]) || pop;

    always_ff @(posedge clk) begin
      if (load) begin
        data_q[i] <= next;
      end
    end
  end

endmodule
