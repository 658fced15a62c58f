// Widths, encodings and structs shared by the units.
package rwz_pkg;

  // BUILD CONFIGURATION
  localparam int unsigned NUM_CORES = rwz_cfg_pkg::NUM_CORES;
  localparam int unsigned SETS_PER_BANK = rwz_cfg_pkg::SETS_PER_BANK;
  localparam int unsigned TRK_ENTRIES = rwz_cfg_pkg::TRK_ENTRIES;

  // ADDRESS GEOMETRY
  localparam int unsigned PA_W = rwz_cfg_pkg::PA_W;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_W = 1;
  localparam int unsigned SET_W = $clog2(SETS_PER_BANK);
  localparam int unsigned SUBARRAYS = 2;
  localparam int unsigned ROWS_PER_SUBARRAY = SETS_PER_BANK / SUBARRAYS;
  localparam int unsigned ROW_W = SET_W - 1;
  localparam int unsigned TAG_W = LINE_ADDR_W - BANK_W - SET_W;

  // line address bit fields: bank is PA[6], set is PA[6+SET_W:7], tag above
  localparam int unsigned LINE_BANK_LSB = 0;
  localparam int unsigned LINE_SET_LSB = BANK_W;
  localparam int unsigned LINE_TAG_LSB = BANK_W + SET_W;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [ROW_W-1:0] row_idx_t;
  typedef logic [TAG_W-1:0] tag_t;

  // CORES AND DOMAINS
  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned NUM_DOMAINS = 8;
  localparam int unsigned DOMAIN_W = 3;
  localparam int unsigned NUM_WINDOWS = 8;

  typedef logic [NUM_CORES-1:0] core_vec_t;
  typedef logic [CORE_W-1:0] core_idx_t;
  typedef logic [DOMAIN_W-1:0] domain_idx_t;

  // WINDOWS AND RANGES, 4 KiB pages
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned PAGE_W = PA_W - PAGE_LSB;
  localparam int unsigned WINDOW_W = 3;

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [WINDOW_W-1:0] window_idx_t;

  typedef struct packed {
    page_t base;
    page_t limit;  // last page, included
    logic  nc;
  } win_t;

  typedef struct packed {
    logic  valid;
    page_t base;
    page_t limit;  // last page, included
  } page_range_t;

  // SNOOP FILTER ENTRY
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned SF_ENTRY_W = 2 + TAG_W + NUM_CORES;
  localparam int unsigned SF_ECC_W = 7;  // six Hamming bits and one overall parity bit
  localparam int unsigned SF_CODEWORD_W = SF_ENTRY_W + SF_ECC_W;
  localparam int unsigned SHARER_CNT_W = $clog2(NUM_CORES + 1);

  typedef struct packed {
    logic      valid;
    logic      owned;
    tag_t      tag;
    core_vec_t presence;
  } sf_entry_t;

  typedef logic [SF_CODEWORD_W-1:0] sf_codeword_t;
  typedef logic [WAY_W-1:0] way_idx_t;
  typedef logic [NUM_WAYS-1:0] way_vec_t;
  typedef logic [PLRU_W-1:0] plru_t;

  // TRACKER
  localparam int unsigned TRK_W = $clog2(TRK_ENTRIES);
  localparam int unsigned TRK_BI_RESERVED = 4;
  localparam int unsigned TRK_GENERAL = TRK_ENTRIES - TRK_BI_RESERVED;
  localparam int unsigned TRK_SWEEP_BI_MAX = 8;

  typedef logic [TRK_W-1:0] trk_idx_t;
  typedef logic [TRK_ENTRIES-1:0] trk_vec_t;

  // DATA
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned LINE_W = BEAT_W * BEATS_PER_LINE;

  typedef logic [BEAT_W-1:0] beat_t;

  // writeback buffer
  localparam int unsigned WB_SLOTS = 64;
  localparam int unsigned WB_SLOT_W = $clog2(WB_SLOTS);

  typedef logic [WB_SLOT_W-1:0] wb_slot_t;

  // LLC SLICE
  // The slice has the filter's sets and sub-arrays. A data sub-array holds one line of every way of its
  // rows, addressed {row, way}, with eight 64-bit words under SECDED each.
  localparam int unsigned LLC_WAYS = 8;
  localparam int unsigned LLC_WAY_W = 3;
  localparam int unsigned LLC_PLRU_W = LLC_WAYS - 1;
  localparam int unsigned LLC_ENTRY_W = 2 + TAG_W;
  localparam int unsigned LLC_TAG_HAMMING_W = 6;
  localparam int unsigned LLC_TAG_ECC_W = LLC_TAG_HAMMING_W + 1;
  localparam int unsigned LLC_TAG_CODEWORD_W = LLC_ENTRY_W + LLC_TAG_ECC_W;
  localparam int unsigned LLC_LINES_PER_SUBARRAY = ROWS_PER_SUBARRAY * LLC_WAYS;
  localparam int unsigned LLC_LINE_IDX_W = ROW_W + LLC_WAY_W;
  localparam int unsigned LLC_WORD_W = 64;
  localparam int unsigned LLC_WORDS = LINE_W / LLC_WORD_W;
  localparam int unsigned LLC_WORD_HAMMING_W = 7;
  localparam int unsigned LLC_WORD_ECC_W = LLC_WORD_HAMMING_W + 1;
  localparam int unsigned LLC_CHECK_W = LLC_WORDS * LLC_WORD_ECC_W;
  localparam int unsigned LLC_CODEWORD_W = LINE_W + LLC_CHECK_W;

  typedef logic [LLC_WAY_W-1:0] llc_way_idx_t;
  typedef logic [LLC_WAYS-1:0] llc_way_vec_t;
  typedef logic [LLC_PLRU_W-1:0] llc_plru_t;
  typedef logic [LLC_LINE_IDX_W-1:0] llc_line_idx_t;
  typedef logic [LLC_CHECK_W-1:0] llc_check_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    tag_t tag;
  } llc_entry_t;

  typedef logic [LLC_TAG_CODEWORD_W-1:0] llc_tag_codeword_t;

  // LLC DATA UNIT
  // A line in the data arrays is {check, data}, check bits of word i at [8i+7:8i] of the check half.
  localparam int unsigned LLC_POOL_PLACES = rwz_cfg_pkg::LLC_POOL_PLACES;
  localparam int unsigned LLC_POOL_OP_MAX = 2;  // data ops that one S4 can push
  localparam int unsigned LLC_HOLD_PORTS = 3;  // S3 places a cycle: request, its victim's BI, sweep BI
  localparam int unsigned LLC_POOL_CNT_W = 2;
  localparam int unsigned LLC_QUEUE_DEPTH = LLC_POOL_PLACES + TRK_ENTRIES;
  localparam int unsigned LLC_FILL_SLOTS = 4;
  localparam int unsigned LLC_FILL_SLOT_W = 2;
  localparam int unsigned LLC_WB_RD_LATENCY = 1;  // cycles from an accepted read to its line
  localparam int unsigned LLC_WORD_CNT_W = $clog2(LLC_WORDS + 1);
  localparam int unsigned LINE_STRB_W = LINE_W / 8;

  typedef logic [LLC_POOL_CNT_W-1:0] llc_pool_cnt_t;
  typedef logic [LLC_FILL_SLOT_W-1:0] llc_fill_slot_t;
  typedef logic [LLC_CODEWORD_W-1:0] llc_codeword_t;
  typedef logic [LINE_STRB_W-1:0] line_strb_t;
  typedef logic [LLC_WORDS-1:0] llc_word_vec_t;

  typedef enum logic [2:0] {
    LLC_OP_HIT_READ    = 3'd0,  // line to the entry's line-data slot
    LLC_OP_VICTIM_READ = 3'd1,  // line to a writeback-buffer slot
    LLC_OP_WRITE       = 3'd2,  // whole line from a writeback-buffer slot
    LLC_OP_FILL        = 3'd3,  // whole line from the fill buffer
    LLC_OP_MERGE       = 3'd4   // a slot's bytes by their strobes
  } llc_op_e;

  typedef enum logic [1:0] {
    LLC_JOIN_CANCEL = 2'd0,  // no later op, the place is given back
    LLC_JOIN_READ   = 2'd1,
    LLC_JOIN_WRITE  = 2'd2,
    LLC_JOIN_MERGE  = 2'd3   // bypass write piece, bytes by their strobes
  } llc_join_e;

  // data op pushed by S4 into its sub-array's pool
  typedef struct packed {
    llc_op_e       kind;
    llc_line_idx_t line;   // {row, way}
    tag_t          tag;    // of the line in the way, for error reports
    trk_idx_t      entry;  // hit read
    wb_slot_t      slot;   // victim read, write, merge
  } llc_data_op_t;

  // an entry's place for its later op, taken in S3
  typedef struct packed {
    trk_idx_t     entry;
    set_idx_t     set;
    llc_way_idx_t way;
    tag_t         tag;
    logic         fill;   // joins when its R data is in the fill buffer
  } llc_data_hold_t;

  // the tracker's later op of an entry once its data or answer is in
  typedef struct packed {
    trk_idx_t  entry;
    llc_join_e kind;
    wb_slot_t  slot;   // dirty data of a write
  } llc_data_join_t;

  typedef struct packed {
    llc_data_op_t   op;
    logic           pool;       // pool place, else the entry's own
    llc_fill_slot_t fill_slot;
    logic           fill_err;
  } llc_queue_op_t;

  // R beat as it passes into the line-data slot
  typedef struct packed {
    trk_idx_t entry;
    logic     beat;
    logic     err;
    beat_t    data;
  } llc_r_beat_t;

  // whole line into a line-data slot or a writeback-buffer slot, beat 0 in the low half
  typedef struct packed {
    trk_idx_t                   entry;
    logic                       err;
    beat_t [BEATS_PER_LINE-1:0] data;
  } llc_ldb_wr_t;

  typedef struct packed {
    wb_slot_t                   slot;
    logic                       err;
    beat_t [BEATS_PER_LINE-1:0] data;
  } llc_wb_wr_t;

  typedef struct packed {
    llc_op_e       kind;
    logic          pool;
    trk_idx_t      entry;
    wb_slot_t      slot;
    llc_line_idx_t line;
    logic          err;    // line read or left with an uncorrectable word
  } llc_data_done_t;

  typedef struct packed {
    logic uncorrected;
    logic [LLC_WORD_CNT_W-1:0] words;  // words in error
    set_idx_t set;
    llc_way_idx_t way;
    tag_t tag;
    logic [LLC_WAY_W-1:0] word;  // lowest such word
    logic [LLC_WORD_ECC_W-1:0] syndrome;  // of the lowest such word, parity above the Hamming bits
  } llc_data_err_t;

  // LLC LOOKUP
  // What the slice does with a lookup, from the op kind and the filter outcome in S3.
  typedef enum logic [3:0] {
    LLC_CLS_NONE      = 4'd0,  // parked op, or a filter sweep pass
    LLC_CLS_READ      = 4'd1,  // request that needs data and snoops no owner
    LLC_CLS_OWNER     = 4'd2,  // request that snoops an owner
    LLC_CLS_COMP      = 4'd3,  // CleanUnique granted CompE
    LLC_CLS_WRITEBACK = 4'd4,
    LLC_CLS_EVICT     = 4'd5,
    LLC_CLS_BYP_READ  = 4'd6,
    LLC_CLS_BYP_WRITE = 4'd7,
    LLC_CLS_MAINT     = 4'd8   // LLC maintenance pass
  } llc_cls_e;

  // LLC part of an S4 update
  typedef struct packed {
    logic         hit;          // the op's line is held
    llc_way_idx_t way;          // hit or allocated way
    logic         read_hit;     // the entry's data comes from a hit read, no memory read
    logic         pin;          // the entry pins way until it frees
    logic         fill;         // the entry fills way, frees after the fill is written
    logic         later;        // the entry holds a place for one later op
    logic         bi_pin;       // the BI made in this lookup pins bi_way and keeps its dirty data
    llc_way_idx_t bi_way;
    logic         rel_keep;     // a WriteBack written into way, its slot read by the data unit
  } llc_update_t;

  // LLC events counted per bank
  typedef struct packed {
    logic hit;
    logic miss;
    logic dirty_evict;
  } llc_count_t;

  // LLC error classes 8 to 11, in their own capture
  typedef enum logic [1:0] {
    LLC_ERR_TAG_CORRECTED    = 2'd0,
    LLC_ERR_TAG_UNCORRECTED  = 2'd1,
    LLC_ERR_DATA_CORRECTED   = 2'd2,
    LLC_ERR_DATA_UNCORRECTED = 2'd3
  } llc_err_class_e;

  localparam int unsigned LLC_ERR_COUNT_W = 4;  // up to 8 ways in one report
  localparam int unsigned LLC_TAG_ERR_SOURCES = 2 * 2;  // per lane, corrected then uncorrected
  localparam int unsigned LLC_ERR_SOURCES = LLC_TAG_ERR_SOURCES + SUBARRAYS;  // tag, then data per sub-array

  typedef struct packed {
    llc_err_class_e            cls;
    logic [LLC_ERR_COUNT_W-1:0] count;     // events in this report
    logic [BANK_W-1:0]          bank;
    line_addr_t                 line;      // tag bits undefined for an uncorrected tag
    llc_way_idx_t               way;
    logic [LLC_WAY_W-1:0]       word;      // lowest bad word, data classes
    logic [LLC_WORD_ECC_W-1:0]  syndrome;  // tag syndrome in bits 6:0
  } llc_err_event_t;

  // victim or maintenance write: a writeback slot taken in S3 that joins the line's memory order at once
  typedef struct packed {
    wb_slot_t   slot;
    line_addr_t line;
  } wb_take_t;

  // a WriteBack slot that S3 sends to memory
  typedef struct packed {
    wb_slot_t   slot;
    line_addr_t line;
  } wb_join_t;

  // a kept slot of snoop or bypass data holds its whole line
  typedef struct packed {
    trk_idx_t entry;
    wb_slot_t slot;
  } wb_kept_t;

  // CORE CHANNELS
  localparam int unsigned REQ_ID_W = 4;  // sixteen requests outstanding per core
  localparam int unsigned REL_ID_W = 2;  // four releases outstanding per core
  localparam int unsigned SNP_TAG_W = BANK_W + TRK_W;
  localparam int unsigned CORE_MAX_REQS = 16;
  localparam int unsigned CORE_MAX_RELS = 4;

  typedef logic [REQ_ID_W-1:0] req_id_t;
  typedef logic [REL_ID_W-1:0] rel_id_t;
  typedef logic [SNP_TAG_W-1:0] snp_tag_t;

  typedef enum logic [1:0] {
    REQ_READ_SHARED  = 2'd0,
    REQ_READ_UNIQUE  = 2'd1,
    REQ_CLEAN_UNIQUE = 2'd2,
    REQ_RESERVED     = 2'd3
  } req_opcode_e;

  typedef enum logic {
    REL_WRITE_BACK = 1'b0,
    REL_EVICT      = 1'b1
  } rel_opcode_e;

  typedef enum logic [2:0] {
    SRSP_NO_COPY         = 3'd0,
    SRSP_SHARED          = 3'd1,
    SRSP_DATA_SHARED     = 3'd2,
    SRSP_DATA_INVALID    = 3'd3,
    SRSP_RELEASE_PENDING = 3'd4
  } srsp_kind_e;

  typedef enum logic {
    SNP_SHARED  = 1'b0,
    SNP_INVALID = 1'b1
  } snp_opcode_e;

  typedef enum logic [1:0] {
    RSP_DATA_E   = 2'd0,
    RSP_DATA_S   = 2'd1,
    RSP_COMP_E   = 2'd2,
    RSP_REL_COMP = 2'd3
  } rsp_opcode_e;

  // REQ: one transfer
  typedef struct packed {
    req_opcode_e opcode;
    req_id_t     id;
    line_addr_t  addr;
  } core_req_t;

  // REL: WriteBack is two transfers (lower half first, last on the second), Evict is one with last set
  typedef struct packed {
    rel_opcode_e opcode;
    rel_id_t     id;
    line_addr_t  addr;
    logic        last;
    beat_t       data;
  } core_rel_t;

  // SRSP: data kinds are two transfers, the others one with last set
  typedef struct packed {
    srsp_kind_e kind;
    logic       dirty;
    snp_tag_t   tag;
    logic       last;
    beat_t      data;
  } core_srsp_t;

  // SNP: one transfer
  typedef struct packed {
    snp_opcode_e opcode;
    snp_tag_t    tag;
    line_addr_t  addr;
  } core_snp_t;

  // RSP: DataE and DataS are two transfers, CompE and RelComp one with last set
  typedef struct packed {
    rsp_opcode_e opcode;
    req_id_t     id;
    logic        err;
    logic        last;
    beat_t       data;
  } core_rsp_t;

  // AXI
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_DATA_W = BEAT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned MEM_ID_W = 6;
  localparam int unsigned BYP_ID_W = 4;

  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'b10;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // BYPASS LINE PIECES
  localparam int unsigned BYP_PIECES = 16;  // bypass piece slots per bank
  localparam int unsigned BYP_PIECE_W = $clog2(BYP_PIECES);

  typedef logic [BYP_PIECE_W-1:0] byp_piece_idx_t;

  typedef struct packed {
    logic           write;
    byp_piece_idx_t piece;
    line_addr_t     line;
  } byp_piece_t;

  // INGRESS TO STAGE A
  typedef struct packed {
    logic           byp;
    logic           byp_write;
    byp_piece_idx_t piece;
    core_idx_t   core;
    req_opcode_e opcode;
    req_id_t     id;
    line_addr_t  line;
  } ing_req_t;

  typedef struct packed {
    core_idx_t   core;
    rel_opcode_e opcode;
    rel_id_t     id;
    line_addr_t  line;
    wb_slot_t    slot;  // WriteBack data
  } ing_rel_t;

  // SRSP beat routed to its bank
  typedef struct packed {
    core_idx_t  core;
    core_srsp_t srsp;
  } ing_srsp_t;

  // PIPELINE OP
  typedef enum logic [1:0] {
    OP_REQ = 2'd0,
    OP_REL = 2'd1,
    OP_BYP = 2'd2,
    OP_SWP = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e    kind;
    logic        byp_write;
    byp_piece_idx_t piece;
    logic        replay;
    trk_idx_t    entry;
    core_idx_t   core;
    req_opcode_e req_opcode;
    rel_opcode_e rel_opcode;
    req_id_t     id;           // request id, or release id zero-extended
    line_addr_t  line;
    core_vec_t   domain_mask;  // requester's domain cores
    logic        strict;
    wb_slot_t    slot;         // WriteBack data of a release
  } sf_op_t;

  // REPLAY AND ADMISSION
  typedef struct packed {
    trk_idx_t       entry;
    logic           byp;
    logic           byp_write;
    byp_piece_idx_t piece;
    core_idx_t      core;
    req_opcode_e    opcode;
    req_id_t        id;
    line_addr_t     line;
  } trk_replay_t;

  typedef struct packed {
    trk_idx_t       entry;
    logic           byp;
    logic           byp_write;
    byp_piece_idx_t piece;
    core_idx_t      core;
    req_opcode_e    opcode;
    req_id_t        id;
    line_addr_t     line;
  } trk_alloc_t;

  // S1 SEARCH
  typedef struct packed {
    op_kind_e   kind;
    trk_idx_t   entry;
    line_addr_t line;
  } trk_search_t;

  // S4 UPDATE, one per lookup
  typedef struct packed {
    op_kind_e    kind;
    trk_idx_t    entry;          // request entry, unused for releases
    line_addr_t  line;
    logic        park;           // lookup refused, S4 write suppressed
    logic        park_for_bi;    // parked for a BI entry
    // request outcome
    core_idx_t   core;
    rsp_opcode_e rsp_opcode;
    logic        need_data;      // response carries a line
    logic        mem_read_s3;    // memory read left in S3
    logic        owner_snooped;  // owner may supply data
    core_idx_t   owner;
    snp_opcode_e snp_opcode;
    core_vec_t   snp_targets;
    // victim
    logic        bi_valid;
    line_addr_t  bi_line;
    core_vec_t   bi_targets;
    logic        bi_owned;
    core_idx_t   bi_owner;
    logic        bi_sweep;       // sweep BI, general entry
    snp_opcode_e bi_snp_opcode;  // SnpShared for a clean sweep, else SnpInvalid
    // release
    core_idx_t   rel_core;
    logic        rel_hit;        // release hit in filter
    // slice
    llc_update_t llc;
  } trk_update_t;

  // TRACKER TO SNOOP ENGINE
  typedef struct packed {
    trk_idx_t    entry;
    logic        is_bi;
    line_addr_t  line;
    snp_opcode_e opcode;
    core_vec_t   targets;
    logic        owner_snooped;
    core_idx_t   owner;
    logic        want_data;      // data to line-data slot
    logic        llc_keep;       // dirty data kept for the slice, not sent to memory
  } snp_start_t;

  typedef struct packed {
    trk_idx_t entry;
    logic     data_in_slot;  // answer data in slot
    logic     dirty;         // dirty data to writeback buffer
  } snp_done_t;

  // MEMORY READ REQUEST
  typedef struct packed {
    trk_idx_t       entry;
    logic           byp;      // bypass read piece
    byp_piece_idx_t piece;
    line_addr_t     line;
    logic           llc_hit;  // bypass read served by the slice, no AR
  } mem_rd_req_t;

  typedef struct packed {
    trk_idx_t entry;
    logic     err;
  } mem_rd_done_t;

  // BEAT INTO THE WRITEBACK BUFFER
  typedef struct packed {
    line_addr_t line;
    trk_idx_t   entry;     // snoop data
    logic       llc_keep;  // the slot waits for a decision or for the slice, not joined on arrival
    logic       last;
    beat_t      data;
  } wb_beat_t;

  // BEAT INTO THE LINE-DATA BUFFER
  typedef struct packed {
    trk_idx_t entry;
    logic     beat;
    beat_t    data;
  } ldb_wr_t;

  // BYPASS DATA
  typedef struct packed {
    trk_idx_t                entry;
    byp_piece_idx_t          piece;
    line_addr_t              line;
    logic                    last;  // beat 1
    logic                    llc_keep;  // the piece hit, its data goes into the slice
    logic [AXI_STRB_W-1:0]   strb;
    beat_t                   data;
  } byp_wb_beat_t;

  typedef struct packed {
    byp_piece_idx_t piece;
    trk_idx_t       entry;
    logic           llc_keep;
  } byp_go_t;

  typedef struct packed {
    byp_piece_idx_t piece;
    logic           beat;
    logic           err;
    beat_t          data;
  } byp_rbeat_t;

  typedef struct packed {
    byp_piece_idx_t piece;
    logic           err;
  } byp_bresp_t;

  // a whole line as read by the router, beat 0 in the low half
  typedef beat_t [BEATS_PER_LINE-1:0] line_data_t;

  // RESPONSES TOWARD THE CORES
  typedef struct packed {
    trk_idx_t    entry;
    core_idx_t   core;
    rsp_opcode_e opcode;
    req_id_t     id;
    logic        err;
  } rtr_rsp_req_t;

  typedef struct packed {
    core_idx_t core;
    rel_id_t   id;
  } rtr_relcomp_t;

  // SWEEP WALKER
  // A pass selects the valid ways of one set that are in scope: by page range, or by any presence bit
  // in cores. Clean snoops the owner of an owned selected line with SnpShared and clears owned.
  // Clean-invalidate removes the bits in cores (by_range: every bit) and snoops them with SnpInvalid.
  typedef struct packed {
    logic      llc;  // LLC maintenance, by range
    logic      clean_only;
    logic      by_range;
    page_t     base;
    page_t     limit;
    core_vec_t cores;
  } swp_scope_t;

  typedef struct packed {
    set_idx_t set;
    logic     revisit;  // way left for later pass
  } swp_pass_done_t;

  // RECONFIGURATION COMMANDS
  typedef enum logic [1:0] {
    CMD_NONE   = 2'd0,
    CMD_MOVE   = 2'd1,
    CMD_WINDOW = 2'd2,
    CMD_MAINT  = 2'd3
  } rcfg_op_e;

  typedef enum logic [1:0] {
    SCOPE_RANGE    = 2'd0,
    SCOPE_CORE     = 2'd1,
    SCOPE_DOMAIN   = 2'd2,
    SCOPE_RESERVED = 2'd3
  } maint_scope_e;

  typedef struct packed {
    rcfg_op_e     op;
    window_idx_t  window;
    logic         maint_clean_inv;
    logic         maint_llc;
    maint_scope_e scope;
    logic [3:0]   arg;
    page_t        maint_base;
    page_t        maint_limit;
  } rcfg_cmd_t;

  localparam int unsigned EPOCH_W = 16;

  // ERROR EVENTS
  typedef enum logic [2:0] {
    ERR_ECC_CORRECTED   = 3'd0,
    ERR_ECC_UNCORRECTED = 3'd1,
    ERR_DOMAIN          = 3'd2,
    ERR_PROTOCOL        = 3'd3,
    ERR_MEM_READ        = 3'd4,
    ERR_MEM_WRITE       = 3'd5,
    ERR_BYPASS_DECODE   = 3'd6,
    ERR_COMMAND         = 3'd7
  } err_class_e;

  localparam int unsigned ERR_COUNT_W = WAY_W + 1;
  localparam int unsigned ECC_ERR_KINDS = 2;  // corrected, then uncorrected
  localparam int unsigned PIPE_ERR_SOURCES = 2 * ECC_ERR_KINDS + 1;  // tag errors, then policy
  localparam int unsigned MEM_ERR_SOURCES = 2;  // R, then B
  localparam int unsigned BANK_ERR_SOURCES = PIPE_ERR_SOURCES + 1 + MEM_ERR_SOURCES;  // pipeline, snoop engine, memory

  typedef struct packed {
    err_class_e cls;
    logic [ERR_COUNT_W-1:0] count;  // events in this report
    logic [BANK_W-1:0] bank;
    line_addr_t line;
    core_idx_t core;
    way_idx_t way;
    logic [SF_ECC_W-1:0] syndrome;
  } err_event_t;

  // REGISTER FIELDS
  localparam int unsigned REG_CORE_W = 4;  // core field of RWZ_ERR_INFO

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [9:0]         reserved1;
    rcfg_op_e           op;
    logic [1:0]         reserved0;
    logic               init;
    logic               busy;
  } reg_status_t;

  typedef struct packed {
    logic [11:0]  reserved3;
    logic [3:0]   arg;
    logic [3:0]   reserved2;
    logic         target;  // LLC, else filter
    maint_scope_e scope;
    logic         maint_op;  // clean-invalidate, else clean
    logic         reserved1;
    window_idx_t  window;
    logic [1:0]   reserved0;
    rcfg_op_e     op;
  } reg_rcfg_cmd_t;

  typedef struct packed {
    logic [8:0]          reserved1;
    logic [SF_ECC_W-1:0] syndrome;
    way_idx_t            way;
    logic [REG_CORE_W-1:0] core;
    logic [BANK_W-1:0]   bank;
    err_class_e          cls;
    logic [1:0]          reserved0;
    logic                overflow;
    logic                valid;
  } reg_err_info_t;

endpackage
