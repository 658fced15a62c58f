// Simulation form of the S3 ownership proof.
module rwz_sf_prop_chk
  import rwz_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input sf_entry_t    [NUM_WAYS-1:0]   entry,
    input logic                          way_write,
    input sf_entry_t                     way_entry,
    input logic                          policy_err_valid,
    input err_class_e                    policy_err_cls
);

  // disable iff samples the reset on the clock, which only the checker does
  /* verilator lint_off SYNCASYNCNET */

  // the tag is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic exclusive(input sf_entry_t candidate);
    return !(candidate.valid && candidate.owned) || $onehot(candidate.presence);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic ways_exclusive;

  always_comb begin
    ways_exclusive = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      ways_exclusive &= exclusive(entry[w]);
    end
  end

  // EXCLUSIVE OWNERSHIP
  a_owned_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      ways_exclusive && way_write && !(policy_err_valid && (policy_err_cls == ERR_DOMAIN))
      |-> exclusive(way_entry));

  /* verilator lint_on SYNCASYNCNET */

endmodule
