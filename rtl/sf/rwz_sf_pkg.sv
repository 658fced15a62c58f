// Types shared by the stages and lanes of the snoop-filter pipeline.
package rwz_sf_pkg;
  import rwz_pkg::*;

  typedef logic [SHARER_CNT_W-1:0] sharer_cnt_t;

  // pLRU sets per word
  localparam int unsigned PLRU_SETS_PER_WORD = (ROWS_PER_SUBARRAY >= 4) ? 4 : ROWS_PER_SUBARRAY;
  localparam int unsigned PLRU_SLOT_W = (PLRU_SETS_PER_WORD > 1) ? $clog2(PLRU_SETS_PER_WORD) : 1;

  typedef plru_t [PLRU_SETS_PER_WORD-1:0] plru_word_t;

  // Latest contents of one set, as read, corrected and forwarded. Check bits are made again at the
  // write port, so the pipeline carries the entries alone.
  typedef struct packed {
    sf_entry_t [NUM_WAYS-1:0]   entry;
    sharer_cnt_t [NUM_WAYS-1:0] sharers;
    plru_t                      plru;
    llc_entry_t [LLC_WAYS-1:0]  llc_entry;
    llc_plru_t                  llc_plru;
  } set_state_t;

  // older write to a set
  typedef struct packed {
    logic       valid;   // written by an unparked op
    logic       filter;  // the filter part is a source too, not a piece
    set_idx_t   set;
    set_state_t state;
  } set_write_t;

  // next S4 forwarding source
  typedef struct packed {
    logic     valid;   // not parked
    logic     filter;  // not a piece
    logic     lane;
    set_idx_t set;
  } sub_slot_t;

  // lowest erring way per kind
  typedef struct packed {
    logic                valid;
    err_class_e          cls;
    way_idx_t            way;
    tag_t                tag;
    logic [SF_ECC_W-1:0] syndrome;
  } err_capture_t;

  // lowest erring LLC way per kind
  typedef struct packed {
    logic                     valid;
    llc_way_idx_t             way;
    tag_t                     tag;
    logic [LLC_TAG_ECC_W-1:0] syndrome;
  } llc_err_capture_t;

endpackage
