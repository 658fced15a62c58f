// Build configuration for the LLC data unit proof: the formal build with 2 tracker entries and 3 pool places.
package rwz_cfg_pkg;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned SETS_PER_BANK = 4;
  // The data unit uses the entry number only to index its places.
  localparam int unsigned TRK_ENTRIES = 2;
  // The harness marks the ops it follows in the tag, which the data unit carries only for its error
  // reports, so the 4-bit tag of a 13-bit address is enough.
  localparam int unsigned PA_W = 13;
  // Stage A still takes up to two places an op, so a sub-array's queue holds 3 + 2 ops.
  localparam int unsigned LLC_POOL_PLACES = 3;

endpackage
