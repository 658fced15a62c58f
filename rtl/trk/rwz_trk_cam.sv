// Line store and hazard CAM of the tracker, with each search carried from S1 to S4.
module rwz_trk_cam
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE WRITES
    input  logic       alloc_valid,
    input  trk_idx_t   alloc_entry,
    input  line_addr_t alloc_line,
    input  logic       birth_valid,
    input  trk_idx_t   birth_entry,
    input  line_addr_t birth_line,
    output line_addr_t entry_line [TRK_ENTRIES],

    // ENTRY STATE
    input trk_vec_t                   active_entries,
    input logic     [TRK_GENERAL-1:0] pending_entries,                  // waiting or parked
    input logic     [TRK_GENERAL-1:0] older             [TRK_GENERAL],
    input trk_vec_t                   freed_entries,
    input logic                       bi_free_valid,
    input trk_idx_t                   bi_free_entry,
    input logic                       request_free_valid,
    input trk_idx_t                   request_free_entry,

    // SEARCH
    input logic search_valid_s1,
    input trk_search_t search_s1,
    output logic hazard_s3,
    output logic [TRK_GENERAL-1:0] older_s3,  // entries admitted before the op in S3
    output logic note_s4,  // a free to wake the op in S4 if it parks
    output trk_vec_t match_s4,

    // FREE AND BIRTH COMPARES
    output trk_vec_t request_free_match,  // line of the request freed last cycle
    output logic [TRK_GENERAL-1:0] bi_free_match,  // line of the BI freed last cycle
    output logic [TRK_GENERAL-1:0] birth_match     // line of the BI born this cycle
);

  line_addr_t line_q[TRK_ENTRIES];
  trk_vec_t alloc_onehot;
  trk_vec_t birth_onehot;

  logic valid_s2_q;
  logic valid_s3_q;
  op_kind_e kind_s2_q;
  op_kind_e kind_s3_q;
  trk_idx_t entry_s2_q;
  line_addr_t line_s2_q;
  line_addr_t line_s3_q;
  trk_vec_t match_s1;
  trk_vec_t match_s2_q;
  trk_vec_t match_s3_q;
  trk_vec_t match_s4_q;
  logic note_s4_q;
  logic [TRK_GENERAL-1:0] older_row_s2;
  logic [TRK_GENERAL-1:0] older_s3_q;

  logic request_free_pending_q;
  logic bi_free_pending_q;
  line_addr_t request_free_line_q;
  line_addr_t bi_free_line_q;

  // A match vector is only right for lines already stored, so each stage rewrites the bits of
  // entries whose line is written in the same cycle.
  function automatic trk_vec_t refresh(input trk_vec_t match, input line_addr_t line,
                                       input trk_vec_t alloc_bits, input line_addr_t alloc_addr,
                                       input trk_vec_t birth_bits, input line_addr_t birth_addr);
    trk_vec_t alloc_hit;
    trk_vec_t birth_hit;
    alloc_hit = alloc_bits & {TRK_ENTRIES{alloc_addr == line}};
    birth_hit = birth_bits & {TRK_ENTRIES{birth_addr == line}};
    return (match & ~alloc_bits & ~birth_bits) | alloc_hit | birth_hit;
  endfunction

  function automatic line_addr_t select_line(input line_addr_t lines[TRK_ENTRIES],
                                             input trk_idx_t entry);
    line_addr_t line;
    line = '0;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      line |= lines[i] & {LINE_ADDR_W{entry == TRK_W'(i)}};
    end
    return line;
  endfunction

  // LINE STORE
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      alloc_onehot[i] = alloc_valid && (alloc_entry == TRK_W'(i));
      birth_onehot[i] = birth_valid && (birth_entry == TRK_W'(i));
    end
  end

  for (genvar i = 0; i < TRK_ENTRIES; i++) begin : g_line
    always_ff @(posedge clk) begin
      if (alloc_onehot[i]) begin
        line_q[i] <= alloc_line;
      end else if (birth_onehot[i]) begin
        line_q[i] <= birth_line;
      end
    end
  end

  assign entry_line = line_q;

  // S1 COMPARE
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      match_s1[i] = (line_q[i] == search_s1.line);
    end
  end

  // SEARCH PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      note_s4_q  <= 1'b0;
    end else begin
      valid_s2_q <= search_valid_s1;
      valid_s3_q <= valid_s2_q;
      if (valid_s3_q) begin
        note_s4_q <= (freed_entries & match_s3_q) != '0;
      end
    end
  end

  always_comb begin
    older_row_s2 = '0;
    for (int e = 0; e < TRK_GENERAL; e++) begin
      older_row_s2 |= older[e] & {TRK_GENERAL{entry_s2_q == TRK_W'(e)}};
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_s1) begin
      kind_s2_q <= search_s1.kind;
      entry_s2_q <= search_s1.entry;
      line_s2_q <= search_s1.line;
      match_s2_q <= refresh(
          match_s1, search_s1.line, alloc_onehot, alloc_line, birth_onehot, birth_line
      );
    end
    if (valid_s2_q) begin
      kind_s3_q <= kind_s2_q;
      line_s3_q <= line_s2_q;
      match_s3_q <= refresh(
          match_s2_q, line_s2_q, alloc_onehot, alloc_line, birth_onehot, birth_line
      );
      // an entry admitted now is younger than the op, yet the matrix row still shows its last user
      older_s3_q <= older_row_s2 & ~alloc_onehot[TRK_GENERAL-1:0];
    end
    if (valid_s3_q) begin
      match_s4_q <=
          refresh(match_s3_q, line_s3_q, alloc_onehot, alloc_line, birth_onehot, birth_line);
    end
  end

  // HAZARD DECISION
  // A BI born in S4 of the op directly ahead exists only at the end of this cycle, so its line is
  // compared here. A request activating there needs no compare: were it younger than this op,
  // it would have parked behind it. A free in this same cycle still counts as a hazard and is
  // covered by the wake note, which keeps the router's done off the path into S3.
  always_comb begin
    logic holder;
    logic older_pending;
    logic ahead;
    holder = (match_s3_q & active_entries) != '0;
    older_pending = (match_s3_q[TRK_GENERAL-1:0] & pending_entries & older_s3_q) != '0;
    ahead = birth_valid && (birth_line == line_s3_q);
    hazard_s3 = valid_s3_q && (kind_s3_q != OP_REL) && (holder || older_pending || ahead);
  end

  assign older_s3 = older_s3_q;

  // WAKE NOTE
  // Frees are compared against parked entries a cycle later, so that compare already covers an
  // op parked by then. Only a holder freed while the op sits in S3 can be missed by both, so the
  // op notes it and is requeued at once if it parks. A park for want of a BI entry needs no note,
  // since that wake is a level.
  assign note_s4  = note_s4_q;
  assign match_s4 = match_s4_q;

  // FREE COMPARES
  // The freed line is registered and compared a cycle later against the lines of every entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_free_pending_q <= 1'b0;
      bi_free_pending_q <= 1'b0;
    end else begin
      request_free_pending_q <= request_free_valid;
      bi_free_pending_q <= bi_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (request_free_valid) begin
      request_free_line_q <= select_line(line_q, request_free_entry);
    end
    if (bi_free_valid) begin
      bi_free_line_q <= select_line(line_q, bi_free_entry);
    end
  end

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      request_free_match[i] = request_free_pending_q && (line_q[i] == request_free_line_q);
    end
    for (int i = 0; i < TRK_GENERAL; i++) begin
      bi_free_match[i] = bi_free_pending_q && (line_q[i] == bi_free_line_q);
      birth_match[i]   = line_q[i] == birth_line;
    end
  end

endmodule
