// Tag errors of one kind in a read set: the lowest bad way with its tag and syndrome.
module rwz_sf_ecc_note
  import rwz_pkg::*;
  import rwz_sf_pkg::*;
(
    input  logic                                      enable,
    input  err_class_e                                cls,
    input  way_vec_t                                  ways,
    input  sf_codeword_t [NUM_WAYS-1:0]               fixed,
    input  logic         [NUM_WAYS-1:0][SF_ECC_W-1:0] syndrome,
    output ecc_note_t                                 note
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

  assign note.valid    = enable && (ways != '0);
  assign note.cls      = cls;
  assign note.way      = lowest;
  assign note.tag      = fixed[lowest][NUM_CORES+:TAG_W];
  assign note.syndrome = syndrome[lowest];

endmodule
