// Snoop offer of one core.
module rwz_snp_send
  import rwz_pkg::*;
#(
    parameter logic [BANK_W-1:0] BANK = '0
) (
    input logic clk,
    input logic rst_n,

    // PENDING SENDS
    input  trk_vec_t                      send_pending,
    input  line_addr_t  [TRK_ENTRIES-1:0] entry_line,
    input  snp_opcode_e [TRK_ENTRIES-1:0] entry_opcode,
    output trk_vec_t                      send_taken,    // entry loaded into the offer
    output trk_vec_t                      send_done,     // snoop taken by the port

    // OFFER
    output logic      snp_valid,
    output core_snp_t snp,
    input  logic      snp_ready
);

  trk_vec_t    pick_grant;
  trk_idx_t    pick_entry;
  logic        pick_valid;
  logic        load;
  line_addr_t  pick_line;
  snp_opcode_e pick_opcode;
  logic        offer_valid_q;
  core_snp_t   offer_q;

  // NEXT ENTRY
  // Round robin over groups of eight entries, then within the chosen group, so no priority chain is
  // wider than eight.
  rwz_group_rr_arb #(
      .N         (TRK_ENTRIES),
      .GROUP_SIZE(8)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (send_pending),
      .advance    (load),
      .grant      (pick_grant),
      .grant_idx  (pick_entry),
      .grant_valid(pick_valid)
  );

  // The send bit clears when the entry enters the offer register, so the pending vector never
  // holds the entry on offer and a new pick can load in the cycle the old offer is taken.
  assign load = pick_valid && (!offer_valid_q || snp_ready);
  assign send_taken = load ? pick_grant : '0;

  always_comb begin
    pick_line   = '0;
    pick_opcode = SNP_SHARED;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      pick_line = pick_line | (entry_line[e] & {LINE_ADDR_W{pick_grant[e]}});
      if (pick_grant[e] && (entry_opcode[e] == SNP_INVALID)) begin
        pick_opcode = SNP_INVALID;
      end
    end
  end

  // OFFER REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (load) begin
      offer_valid_q <= 1'b1;
    end else if (snp_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      offer_q.opcode <= pick_opcode;
      offer_q.tag    <= {BANK, pick_entry};
      offer_q.addr   <= pick_line;
    end
  end

  assign snp_valid = offer_valid_q;
  assign snp       = offer_q;

  always_comb begin
    send_done = '0;
    send_done[offer_q.tag[TRK_W-1:0]] = offer_valid_q && snp_ready;
  end

endmodule
