// Build configuration for the quiesce-progress proof: the formal build with two general tracker entries.
package rwz_cfg_pkg;

  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned SETS_PER_BANK = 4;
  localparam int unsigned TRK_ENTRIES = 6;

endpackage
