// Build configuration for the quiesce-progress proof: the formal build with two general tracker entries.
package rwz_cfg_pkg;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned SETS_PER_BANK = 4;
  localparam int unsigned TRK_ENTRIES = 6;
  // Addresses are cut to 13 bits, the least that keeps one page and one tag bit, because the harness
  // draws lines from two values and the unused address bits more than doubled the proof's state.
  localparam int unsigned PA_W = 13;
  localparam int unsigned LLC_POOL_PLACES = 16;  // pool places of each LLC data sub-array's queue

endpackage
