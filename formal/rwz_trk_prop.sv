// Tracker proof properties, each a clocked assertion of one expression.
module rwz_trk_prop
  import rwz_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [TRK_GENERAL-1:0] waiting_entries,
    input logic [TRK_GENERAL-1:0] parked_entries,
    input logic [TRK_GENERAL-1:0] request_active,
    input logic [TRK_GENERAL-1:0] byp_q,
    input logic [TRK_GENERAL-1:0] alloc_onehot,
    input logic [TRK_GENERAL-1:0] activate_onehot,
    input logic [TRK_GENERAL-1:0] free_onehot,
    input line_addr_t             entry_line     [TRK_ENTRIES],
    input logic                   trk_rtr_rsp_valid,
    input rtr_rsp_req_t           trk_rtr_rsp,
    input logic                   rtr_trk_rsp_ready
);

  localparam int unsigned GENERAL = TRK_GENERAL;

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t live;
  gen_vec_t pending;

  assign live    = waiting_entries | parked_entries | request_active;
  assign pending = waiting_entries | parked_entries;

  // ADMISSION ORDER
  // Kept here apart from the tracker's own age matrix: row i holds the entries admitted before i
  // and not freed since.
  gen_vec_t before_q[GENERAL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < GENERAL; i++) begin
        before_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < GENERAL; i++) begin
        if (alloc_onehot[i]) begin
          before_q[i] <= live & ~free_onehot;
        end else begin
          before_q[i] <= before_q[i] & ~free_onehot & ~alloc_onehot;
        end
      end
    end
  end

  // RESPONSES PER ADMISSION
  gen_vec_t answered_q;
  logic     rsp_taken;
  gen_vec_t rsp_onehot;

  assign rsp_taken = trk_rtr_rsp_valid && rtr_trk_rsp_ready;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      rsp_onehot[i] = rsp_taken && (trk_rtr_rsp.entry == TRK_W'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= (answered_q | rsp_onehot) & ~alloc_onehot;
    end
  end

  // PAIRS OF ONE LINE
  gen_vec_t same_line[GENERAL];
  logic     two_active;
  logic     order_broken;
  logic     piece_overtakes;

  always_comb begin
    two_active = 1'b0;
    order_broken = 1'b0;
    piece_overtakes = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      for (int j = 0; j < GENERAL; j++) begin
        same_line[i][j] = (i != j) && (entry_line[i] == entry_line[j]);
      end
      if (request_active[i] && ((request_active & same_line[i]) != '0)) begin
        two_active = 1'b1;
      end
      if (activate_onehot[i] && ((before_q[i] & pending & same_line[i]) != '0)) begin
        order_broken = 1'b1;
      end
      if (activate_onehot[i] && byp_q[i] && ((before_q[i] & live & ~byp_q & same_line[i]) != '0)) begin
        piece_overtakes = 1'b1;
      end
    end
  end

  // HAZARD ORDERING
  p_order :
  assert property (@(posedge clk) !rst_n || !order_broken);
  p_piece_order :
  assert property (@(posedge clk) !rst_n || !piece_overtakes);

  // EXCLUSIVE LINE
  // Back-invalidations sit in their own entries and may stand beside an ACTIVE request.
  p_one_active :
  assert property (@(posedge clk) !rst_n || !two_active);

  // EXACTLY ONCE
  p_rsp_once :
  assert property (@(posedge clk) !rst_n || ((rsp_onehot & ~(request_active & ~byp_q & ~answered_q)) == '0));
  p_free_answered :
  assert property (@(posedge clk) !rst_n
      || ((free_onehot & request_active & ~byp_q & ~(answered_q | rsp_onehot)) == '0));

endmodule
