// Tag errors of one kind in a read set: how many ways, and the lowest one's tag and syndrome.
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
  logic [ERR_COUNT_W-1:0] count;

  always_comb begin
    lowest = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        lowest = WAY_W'(w);
      end
    end
  end

  always_comb begin
    count = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      count = count + ERR_COUNT_W'(ways[w]);
    end
  end

  assign note.valid    = enable && (ways != '0);
  assign note.cls      = cls;
  assign note.count    = count;
  assign note.way      = lowest;
  assign note.tag      = fixed[lowest][NUM_CORES+:TAG_W];
  assign note.syndrome = syndrome[lowest];

endmodule
