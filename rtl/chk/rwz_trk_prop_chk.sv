// Simulation form of the tracker proof properties.
module rwz_trk_prop_chk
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
    input line_addr_t             entry_line       [TRK_ENTRIES],
    input logic                   trk_rtr_rsp_valid,
    // response entry only
    /* verilator lint_off UNUSEDSIGNAL */
    input rtr_rsp_req_t           trk_rtr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   rtr_trk_rsp_ready
);

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned GENERAL = TRK_GENERAL;

  typedef logic [GENERAL-1:0] gen_vec_t;

  gen_vec_t live;
  gen_vec_t pending;

  assign live    = waiting_entries | parked_entries | request_active;
  assign pending = waiting_entries | parked_entries;

  // ADMISSION ORDER
  // Row i holds the entries admitted before entry i and not freed since, kept apart from the
  // tracker's own age matrix.
  gen_vec_t before_q[GENERAL];

  always_ff @(posedge clk or negedge rst_n) begin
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
  gen_vec_t rsp_onehot;

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      rsp_onehot[i] = trk_rtr_rsp_valid && rtr_trk_rsp_ready && (trk_rtr_rsp.entry == TRK_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= (answered_q | rsp_onehot) & ~alloc_onehot;
    end
  end

  // SAME-LINE PAIRS
  gen_vec_t same_line[GENERAL];

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      for (int j = 0; j < GENERAL; j++) begin
        same_line[i][j] = (i != j) && (entry_line[i] == entry_line[j]);
      end
    end
  end

  for (genvar i = 0; i < GENERAL; i++) begin : g_entry
    // HAZARD ORDERING
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        activate_onehot[i] |-> (before_q[i] & pending & same_line[i]) == '0);
    a_piece_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        activate_onehot[i] && byp_q[i] |-> (before_q[i] & live & ~byp_q & same_line[i]) == '0);

    // EXCLUSIVE LINE
    a_one_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_active[i] |-> (request_active & same_line[i]) == '0);

    // EXACTLY ONCE
    a_rsp_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_onehot[i] |-> request_active[i] && !byp_q[i] && !answered_q[i]);
    a_free_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_onehot[i] && request_active[i] && !byp_q[i] |-> answered_q[i] || rsp_onehot[i]);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
