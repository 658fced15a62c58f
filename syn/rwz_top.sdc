# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 2777
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT DELAYS
# Peers register their outputs and inputs, so each side gets 30% of the period at most.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock core_clk -max [expr {$clock_period * 0.30}] $data_inputs
set_input_delay -clock core_clk -min 20 $data_inputs
set_output_delay -clock core_clk -max [expr {$clock_period * 0.30}] [all_outputs]
set_output_delay -clock core_clk -min 20 [all_outputs]

# RESET
# Reset deasserts through the synchronizer, so its input is not timed against the clock.
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
