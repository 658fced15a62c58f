# Clock and port timing of one bank (rwz_bank) for the layout. Times are in picoseconds (ASAP7 cells).

set clock_period 2780
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT DELAYS
# Every port of the bank faces flops of the shared units or the AXI peer, so each side gets 30% of the
# period. The reset comes from the reset synchronizer of the top and is timed like a data input.
set bank_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock core_clk -max [expr {$clock_period * 0.30}] $bank_inputs
set_input_delay -clock core_clk -min 20 $bank_inputs
set_output_delay -clock core_clk -max [expr {$clock_period * 0.30}] [all_outputs]
set_output_delay -clock core_clk -min 20 [all_outputs]

set_load 2 [all_outputs]
