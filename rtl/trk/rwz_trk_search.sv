// Hazard CAM search of one lane.
module rwz_trk_search
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE WRITES OF THIS CYCLE
    input trk_vec_t         write_entries,
    input line_addr_t       alloc_line,
    input trk_vec_t         alloc_onehot,
    input trk_vec_t   [1:0] birth_onehot,
    input line_addr_t [1:0] birth_line,

    // ENTRY STATE
    input line_addr_t                   entry_line   [TRK_ENTRIES],
    input logic       [TRK_GENERAL-1:0] older        [TRK_GENERAL],
    input trk_vec_t                     freed_entries,

    // SEARCH
    input logic search_valid_s1,
    input trk_search_t search_s1,
    output logic valid_s3,
    output op_kind_e kind_s3,
    output line_addr_t line_s3,
    output trk_vec_t match_s3,
    output logic [TRK_GENERAL-1:0] older_s3,  // entries older than the op
    output logic note_s4,  // holder freed during S3
    output trk_vec_t match_s4
);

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

  // A match vector is only right for lines already stored, so each stage rewrites the bits of
  // entries whose line is written in the same cycle.
  function automatic trk_vec_t refresh(input trk_vec_t match, input line_addr_t line);
    trk_vec_t hits;
    hits = alloc_onehot & {TRK_ENTRIES{alloc_line == line}};
    for (int b = 0; b < 2; b++) begin
      hits |= birth_onehot[b] & {TRK_ENTRIES{birth_line[b] == line}};
    end
    return (match & ~write_entries) | hits;
  endfunction

  // S1 COMPARE
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      match_s1[i] = (entry_line[i] == search_s1.line);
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
      kind_s2_q  <= search_s1.kind;
      entry_s2_q <= search_s1.entry;
      line_s2_q  <= search_s1.line;
      match_s2_q <= refresh(match_s1, search_s1.line);
    end
    if (valid_s2_q) begin
      kind_s3_q  <= kind_s2_q;
      line_s3_q  <= line_s2_q;
      match_s3_q <= refresh(match_s2_q, line_s2_q);
      // an entry admitted now is younger than the op, yet the matrix row still shows its last user
      older_s3_q <= older_row_s2 & ~alloc_onehot[TRK_GENERAL-1:0];
    end
    if (valid_s3_q) begin
      match_s4_q <= refresh(match_s3_q, line_s3_q);
    end
  end

  assign valid_s3 = valid_s3_q;
  assign kind_s3  = kind_s3_q;
  assign line_s3  = line_s3_q;
  assign match_s3 = match_s3_q;
  assign older_s3 = older_s3_q;
  assign note_s4  = note_s4_q;
  assign match_s4 = match_s4_q;

endmodule
