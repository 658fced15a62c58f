// Line store and hazard CAM of the tracker.
module rwz_trk_cam
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE WRITES
    // Birth 0 is a traffic victim in a reserved entry, birth 1 a sweep BI in a general entry.
    input  logic             alloc_valid,
    input  trk_idx_t         alloc_entry,
    input  line_addr_t       alloc_line,
    input  logic       [1:0] birth_valid,
    input  trk_idx_t   [1:0] birth_entry,
    input  line_addr_t [1:0] birth_line,
    output line_addr_t       entry_line [TRK_ENTRIES],

    // ENTRY STATE
    input trk_vec_t active_entries,
    input logic [TRK_GENERAL-1:0] pending_entries,  // waiting or parked
    input logic [TRK_GENERAL-1:0] older[TRK_GENERAL],
    input trk_vec_t freed_entries,
    input logic [TRK_GENERAL-1:0] free_onehot,  // general entry freed now
    input logic free_valid,  // from the pick state, ahead of the grant
    input logic bi_free_valid,
    input trk_idx_t bi_free_entry,

    // TRAFFIC LANE SEARCH
    input  logic                          search_valid_s1,
    input  trk_search_t                   search_s1,
    output logic                          hazard_s3,
    output logic                          active_s3,  // an ACTIVE entry holds the line
    output logic        [TRK_GENERAL-1:0] older_s3,
    output logic                          note_s4,
    output trk_vec_t                      match_s4,

    // SECOND LANE SEARCH
    input  logic        search2_valid_s1,
    input  trk_search_t search2_s1,
    output trk_vec_t    match2_s4,
    output logic        active2_s3,

    // FREE AND BIRTH COMPARES
    output trk_vec_t free_match,  // matches last general free
    output logic [TRK_GENERAL-1:0] bi_free_match,  // matches last BI free
    output logic [TRK_GENERAL-1:0] birth_match[2]  // matches of BIs born now
);

  line_addr_t line_q[TRK_ENTRIES];
  trk_vec_t alloc_onehot;
  trk_vec_t [1:0] birth_onehot;
  trk_vec_t write_entries;

  logic valid_s3;
  op_kind_e kind_s3;
  line_addr_t line_s3;
  trk_vec_t match_s3;

  logic free_pending_q;
  logic bi_free_pending_q;
  line_addr_t free_line_q;
  line_addr_t bi_free_line_q;

  // LINE STORE
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      alloc_onehot[i] = alloc_valid && (alloc_entry == TRK_W'(i));
      for (int b = 0; b < 2; b++) begin
        birth_onehot[b][i] = birth_valid[b] && (birth_entry[b] == TRK_W'(i));
      end
    end
  end

  assign write_entries = alloc_onehot | birth_onehot[0] | birth_onehot[1];

  // The three writers use disjoint entries: free, reserved, and the one kept for a sweep BI.
  for (genvar i = 0; i < TRK_ENTRIES; i++) begin : g_line
    always_ff @(posedge clk) begin
      if (alloc_onehot[i]) begin
        line_q[i] <= alloc_line;
      end else if (birth_onehot[0][i]) begin
        line_q[i] <= birth_line[0];
      end else if (birth_onehot[1][i]) begin
        line_q[i] <= birth_line[1];
      end
    end
  end

  assign entry_line = line_q;

  // SEARCHES
  rwz_trk_search u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_entries  (write_entries),
      .alloc_line     (alloc_line),
      .alloc_onehot   (alloc_onehot),
      .birth_onehot   (birth_onehot),
      .birth_line     (birth_line),
      .entry_line     (line_q),
      .older          (older),
      .freed_entries  (freed_entries),
      .search_valid_s1(search_valid_s1),
      .search_s1      (search_s1),
      .valid_s3       (valid_s3),
      .kind_s3        (kind_s3),
      .line_s3        (line_s3),
      .match_s3       (match_s3),
      .older_s3       (older_s3),
      .note_s4        (note_s4),
      .match_s4       (match_s4)
  );

  // The second lane carries releases and sweep passes, which never park, so only its S4 match
  // and its ACTIVE holder are used.
  logic valid2_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  op_kind_e kind2_s3;
  logic [TRK_GENERAL-1:0] older2_s3;
  logic note2_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t line2_s3;
  trk_vec_t match2_s3;

  rwz_trk_search u_search2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_entries  (write_entries),
      .alloc_line     (alloc_line),
      .alloc_onehot   (alloc_onehot),
      .birth_onehot   (birth_onehot),
      .birth_line     (birth_line),
      .entry_line     (line_q),
      .older          (older),
      .freed_entries  (freed_entries),
      .search_valid_s1(search2_valid_s1),
      .search_s1      (search2_s1),
      .valid_s3       (valid2_s3),
      .kind_s3        (kind2_s3),
      .line_s3        (line2_s3),
      .match_s3       (match2_s3),
      .older_s3       (older2_s3),
      .note_s4        (note2_s4),
      .match_s4       (match2_s4)
  );

  // HAZARD DECISION
  // A BI born in S4 of either lane exists only at the end of this cycle, so its line is compared
  // here. A request activating there needs no compare: were it younger than this op, it would
  // have parked behind it. A free in this same cycle still counts as a hazard and is covered by
  // the wake note, which keeps the free pick off the path into S3.
  always_comb begin
    logic holder;
    logic older_pending;
    logic ahead;
    holder = (match_s3 & active_entries) != '0;
    older_pending = (match_s3[TRK_GENERAL-1:0] & pending_entries & older_s3) != '0;
    ahead = (birth_valid[0] && (birth_line[0] == line_s3))
         || (birth_valid[1] && (birth_line[1] == line_s3));
    hazard_s3 = valid_s3 && (kind_s3 != OP_REL) && (kind_s3 != OP_SWP)
             && (holder || older_pending || ahead);
    active_s3 = valid_s3 && (holder || ahead);
  end

  // ACTIVE HOLDER OF THE SECOND LANE'S LINE
  always_comb begin
    logic holder;
    logic ahead;
    holder = (match2_s3 & active_entries) != '0;
    ahead = (birth_valid[0] && (birth_line[0] == line2_s3))
         || (birth_valid[1] && (birth_line[1] == line2_s3));
    active2_s3 = valid2_s3 && (holder || ahead);
  end

  // FREE COMPARES
  // The freed line is registered and compared a cycle later against the lines of every entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending_q <= 1'b0;
      bi_free_pending_q <= 1'b0;
    end else begin
      free_pending_q <= free_valid;
      bi_free_pending_q <= bi_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) begin
      line_addr_t line;
      line = '0;
      for (int i = 0; i < TRK_GENERAL; i++) begin
        line |= line_q[i] & {LINE_ADDR_W{free_onehot[i]}};
      end
      free_line_q <= line;
    end
    if (bi_free_valid) begin
      line_addr_t line;
      line = '0;
      for (int i = TRK_GENERAL; i < TRK_ENTRIES; i++) begin
        line |= line_q[i] & {LINE_ADDR_W{bi_free_entry == TRK_W'(i)}};
      end
      bi_free_line_q <= line;
    end
  end

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      free_match[i] = free_pending_q && (line_q[i] == free_line_q);
    end
    for (int i = 0; i < TRK_GENERAL; i++) begin
      bi_free_match[i] = bi_free_pending_q && (line_q[i] == bi_free_line_q);
      for (int b = 0; b < 2; b++) begin
        birth_match[b][i] = line_q[i] == birth_line[b];
      end
    end
  end

endmodule
