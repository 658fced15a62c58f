// Number of cores in a presence vector.
module rwz_sf_sharer_count
  import rwz_pkg::*;
(
    input  core_vec_t                    presence,
    output logic      [SHARER_CNT_W-1:0] sharers
);

  always_comb begin
    sharers = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      sharers = sharers + SHARER_CNT_W'(presence[core]);
    end
  end

endmodule
