// Types shared by the modules of the bypass unit.
package rwz_byp_pkg;

  import rwz_pkg::*;

  localparam int unsigned BYP_BURSTS = 8;  // bursts held per direction
  localparam int unsigned BYP_BURST_W = $clog2(BYP_BURSTS);

  typedef logic [BYP_BURST_W-1:0] byp_burst_idx_t;

  localparam int unsigned PIECE_OUT_DEPTH = 2;  // pieces queued toward each bank
  localparam int unsigned PIECE_OUT_CNT_W = $clog2(PIECE_OUT_DEPTH + 1);

  typedef struct packed {
    logic [BYP_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   ok;     // served, else DECERR
    window_idx_t            win;    // window that serves it
  } byp_burst_t;

endpackage
