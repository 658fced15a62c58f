// Build configuration for the tracker's unbounded proofs: the formal build with four general tracker entries.
package rwz_cfg_pkg;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned SETS_PER_BANK = 4;
  localparam int unsigned TRK_ENTRIES = 8;
  localparam int unsigned PA_W = 40;
  localparam int unsigned LLC_POOL_PLACES = 16;  // pool places of each LLC data sub-array's queue

endpackage
