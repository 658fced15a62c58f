// Build configuration for the full-size node.
package rwz_cfg_pkg;

  localparam int unsigned NUM_CORES = 16;
  localparam int unsigned SETS_PER_BANK = 1024;
  localparam int unsigned TRK_ENTRIES = 64;
  localparam int unsigned PA_W = 40;
  localparam int unsigned LLC_POOL_PLACES = 16;  // pool places of each LLC data sub-array's queue

endpackage
