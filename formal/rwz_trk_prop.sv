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
    input logic                   rtr_trk_rsp_ready,
    input logic [TRK_GENERAL-1:0] older          [TRK_GENERAL],
    input logic [TRK_GENERAL-1:0] rsp_taken_q,
    input logic [TRK_GENERAL-1:0] free_pending,
    input logic                   trk_byp_wr_go_valid,
    input byp_go_t                trk_byp_wr_go,
    input logic [TRK_GENERAL-1:0] mem_busy_q,
    input logic [TRK_GENERAL-1:0] sweep_bi,
    input logic [TRK_GENERAL-1:0] byp_write_q,
    input logic [TRK_GENERAL-1:0] snp_busy_q,
    input logic [TRK_GENERAL-1:0] read_s3_q,
    input logic [TRK_GENERAL-1:0] read_wanted_q,
    input logic [1:0]             read_count,
    input logic                   read_head,
    input logic                   read_tail,
    input mem_rd_req_t            read_slot      [2]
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

  // STRENGTHENING
  // Facts of every reachable state, asserted so that an induction step starts only from such states.
  gen_vec_t offer_onehot;
  logic     offer_outside;
  logic     age_differs;
  logic     age_cycle;

  assign offer_outside = trk_rtr_rsp_valid && (trk_rtr_rsp.entry >= TRK_W'(GENERAL));

  // The age matrix is a total order: whoever is older than an entry's elder is older than it too.
  always_comb begin
    age_cycle = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      for (int j = 0; j < GENERAL; j++) begin
        if (older[i][j] && ((older[j] & ~older[i]) != '0)) begin
          age_cycle = 1'b1;
        end
      end
    end
  end

  always_comb begin
    age_differs = 1'b0;
    for (int i = 0; i < GENERAL; i++) begin
      offer_onehot[i] = trk_rtr_rsp_valid && (trk_rtr_rsp.entry == TRK_W'(i));
      if (live[i] && (((older[i] ^ before_q[i]) & live) != '0)) begin
        age_differs = 1'b1;
      end
    end
  end

  logic go_outside;
  gen_vec_t go_onehot;

  assign go_outside = trk_byp_wr_go_valid && (trk_byp_wr_go.entry >= TRK_W'(GENERAL));

  always_comb begin
    for (int i = 0; i < GENERAL; i++) begin
      go_onehot[i] = trk_byp_wr_go_valid && (trk_byp_wr_go.entry == TRK_W'(i));
    end
  end

  p_go_entry :
  assert property (@(posedge clk) !rst_n
      || (!go_outside && ((go_onehot & ~(request_active & byp_q & byp_write_q)) == '0)));

  // DEFERRED READS
  // Each read in the two-slot queue belongs to its own ACTIVE entry, which counts it as busy.
  gen_vec_t queued_reads;
  logic     reads_wrong;

  always_comb begin
    trk_idx_t slot_entry;
    queued_reads = '0;
    reads_wrong = (read_count > 2'd2) || (read_tail != (read_head ^ read_count[0]));
    for (int k = 0; k < 2; k++) begin
      slot_entry = read_slot[read_head^1'(k)].entry;
      if (read_count > 2'(k)) begin
        if (slot_entry >= TRK_W'(GENERAL)) begin
          reads_wrong = 1'b1;
        end else begin
          reads_wrong |= queued_reads[slot_entry] || !request_active[slot_entry]
                      || !mem_busy_q[slot_entry]
                      || (read_slot[read_head^1'(k)].line != entry_line[slot_entry])
                      || (read_slot[read_head^1'(k)].byp != byp_q[slot_entry]);
          queued_reads[slot_entry] = 1'b1;
        end
      end
    end
  end

  p_read_wanted :
  assert property (@(posedge clk) !rst_n || ((read_wanted_q & ~(request_active & ~mem_busy_q)) == '0));
  p_read_queue :
  assert property (@(posedge clk) !rst_n || !reads_wrong);
  p_age_order :
  assert property (@(posedge clk) !rst_n || !age_cycle);
  p_age :
  assert property (@(posedge clk) !rst_n || !age_differs);
  p_offer_entry :
  assert property (@(posedge clk) !rst_n || !offer_outside);
  p_offer_live :
  assert property (@(posedge clk) !rst_n
      || ((offer_onehot & ~(request_active & ~byp_q & rsp_taken_q & ~answered_q)) == '0));
  p_taken_answered :
  assert property (@(posedge clk) !rst_n
      || ((request_active & ~byp_q & rsp_taken_q & ~offer_onehot & ~answered_q) == '0));
  p_taken_idle :
  assert property (@(posedge clk) !rst_n
      || ((request_active & ~byp_q & rsp_taken_q & (mem_busy_q | snp_busy_q | read_wanted_q)) == '0));
  p_answered_taken :
  assert property (@(posedge clk) !rst_n || ((live & answered_q & ~rsp_taken_q) == '0));
  p_pending_unanswered :
  assert property (@(posedge clk) !rst_n || ((pending & answered_q) == '0));
  p_free_pending_live :
  assert property (@(posedge clk) !rst_n
      || ((free_pending & (~(request_active | sweep_bi) | mem_busy_q | read_wanted_q | snp_busy_q)) == '0));
  p_snoop_busy :
  assert property (@(posedge clk) !rst_n
      || (((snp_busy_q & ~(request_active & ~byp_q)) == '0)
          && ((snp_busy_q & ~read_s3_q & (mem_busy_q | read_wanted_q)) == '0)));
  p_free_pending :
  assert property (@(posedge clk) !rst_n || ((free_pending & request_active & ~byp_q & ~answered_q) == '0));

endmodule
