// Windows that hold a served burst on one side of the bypass unit.
module rwz_byp_win_busy
  import rwz_pkg::*;
  import rwz_byp_pkg::*;
(
    input logic [BYP_BURSTS-1:0] burst_valid,
    // ok flag and window read
    /* verilator lint_off UNUSEDSIGNAL */
    input byp_burst_t bursts[BYP_BURSTS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_WINDOWS-1:0] win_busy
);

  always_comb begin
    win_busy = '0;
    for (int i = 0; i < BYP_BURSTS; i++) begin
      if (burst_valid[i] && bursts[i].ok) begin
        win_busy[bursts[i].win] = 1'b1;
      end
    end
  end

endmodule
