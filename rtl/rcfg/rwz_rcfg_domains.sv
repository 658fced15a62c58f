// Checks the shadow domain masks of a MOVE and finds the cores whose domain changes.
module rwz_rcfg_domains
  import rwz_pkg::*;
(
    input core_vec_t [NUM_DOMAINS-1:0] shadow_dmask,
    input core_vec_t [NUM_DOMAINS-1:0] active_dmask,
    output logic shadow_one_each,  // every core is in exactly one shadow domain
    output core_vec_t moving_cores
);

  // A core belongs to the lowest domain whose mask holds it, and to domain 0 when none does.
  function automatic domain_idx_t lowest_domain(logic [NUM_DOMAINS-1:0] member);
    lowest_domain = '0;
    for (int domain = NUM_DOMAINS - 1; domain >= 0; domain--) begin
      if (member[domain]) begin
        lowest_domain = domain_idx_t'(domain);
      end
    end
  endfunction

  logic      [NUM_CORES-1:0][NUM_DOMAINS-1:0] shadow_member;
  logic      [NUM_CORES-1:0][NUM_DOMAINS-1:0] active_member;
  core_vec_t                                  core_one;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        shadow_member[core][domain] = shadow_dmask[domain][core];
        active_member[core][domain] = active_dmask[domain][core];
      end
      core_one[core] = $onehot(shadow_member[core]);
      moving_cores[core] = (lowest_domain(shadow_member[core]) !=
                            lowest_domain(active_member[core]));
    end
  end

  assign shadow_one_each = &core_one;

endmodule
