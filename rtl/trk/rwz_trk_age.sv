// Admission order of the general tracker entries.
module rwz_trk_age
  import rwz_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_GENERAL
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input trk_idx_t alloc_entry,
    output logic [ENTRIES-1:0] older[ENTRIES]  // older[i][j]: entry j was admitted before entry i
);

  // UPPER TRIANGLE
  // Only the pairs i < j are stored, since the lower triangle is their complement.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    assign older[i][i] = 1'b0;

    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_col
      logic before_q;  // entry i was admitted before entry j
      logic touch;

      assign touch = alloc_valid && ((alloc_entry == TRK_W'(i)) || (alloc_entry == TRK_W'(j)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          before_q <= 1'b0;
        end else if (touch) begin
          before_q <= (alloc_entry == TRK_W'(j));
        end
      end

      assign older[j][i] = before_q;
      assign older[i][j] = !before_q;
    end
  end

endmodule
