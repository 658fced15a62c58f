// Lowest erring way of one error kind in a read set.
module rwz_sf_err_capture
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
(
    input  logic                                      enable,
    input  err_class_e                                cls,
    input  way_vec_t                                  ways,
    input  sf_codeword_t [NUM_WAYS-1:0]               fixed,
    input  logic         [NUM_WAYS-1:0][SF_ECC_W-1:0] syndrome,
    output err_capture_t                              capture
);

  way_idx_t lowest;

  always_comb begin
    lowest = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        lowest = WAY_W'(w);
      end
    end
  end

  assign capture.valid    = enable && (ways != '0);
  assign capture.cls      = cls;
  assign capture.way      = lowest;
  assign capture.tag      = fixed[lowest][NUM_CORES+:TAG_W];
  assign capture.syndrome = syndrome[lowest];

endmodule
