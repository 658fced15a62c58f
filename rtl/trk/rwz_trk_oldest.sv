// Oldest member of a set of general tracker entries, as a one-hot vector.
module rwz_trk_oldest #(
    parameter int unsigned ENTRIES = 4
) (
    input  logic [ENTRIES-1:0] candidates,
    input  logic [ENTRIES-1:0] older     [ENTRIES],
    output logic [ENTRIES-1:0] oldest
);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      oldest[i] = candidates[i] && ((candidates & older[i]) == '0);
    end
  end

endmodule
