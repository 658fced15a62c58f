# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 2780
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT DELAYS
# Every port of the bank faces registers of the shared units or the AXI peer, so each side gets 30% of
# the period. The reset comes from the reset synchronizer of the top and is timed like a data input.
# Port delays count from the clock at a register of the bank, not at the clock port, because the units
# on the far side hang on the same tree and are balanced with it. Any register serves, as the tree is
# built to a skew limit.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set bank_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock core_clk -reference_pin $reference_pin -max [expr {$clock_period * 0.30}] \
  $bank_inputs
set_input_delay -clock core_clk -reference_pin $reference_pin -min 20 $bank_inputs
set_output_delay -clock core_clk -reference_pin $reference_pin -max [expr {$clock_period * 0.30}] \
  [all_outputs]
set_output_delay -clock core_clk -reference_pin $reference_pin -min 20 [all_outputs]

set_load 2 [all_outputs]
