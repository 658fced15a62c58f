// Types shared by the stages and lanes of the snoop-filter pipeline.
package rwz_sf_pkg;
  import rwz_pkg::*;

  typedef logic [SHARER_CNT_W-1:0] sharer_cnt_t;

  // latest contents of one set, as read, corrected and forwarded
  typedef struct packed {
    sf_codeword_t [NUM_WAYS-1:0] codeword;
    sharer_cnt_t [NUM_WAYS-1:0]  sharers;
    plru_t                       plru;
  } set_state_t;

  // an older write to a set, visible to younger reads of its sub-array
  typedef struct packed {
    logic       valid;  // made by an op that did not park
    set_idx_t   set;
    set_state_t state;
  } set_write_t;

  // the op of one sub-array in a stage
  typedef struct packed {
    logic     valid;
    set_idx_t set;
  } sub_slot_t;

  // tag errors of one kind found by one lookup
  typedef struct packed {
    logic                   valid;
    err_class_e             cls;
    logic [ERR_COUNT_W-1:0] count;
    way_idx_t               way;
    tag_t                   tag;
    logic [SF_ECC_W-1:0]    syndrome;
  } ecc_note_t;

endpackage
