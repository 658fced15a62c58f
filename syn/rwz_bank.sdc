# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 2777
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clk]
# A hold check launches and captures on one clock edge, so jitter drops out of it, and from clock tree
# synthesis on the bank's own skew is timed. Hold keeps 20 ps for the offset between the reference
# register below and the registers across the ports, which the bank's tree does not see.
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# PORT DELAYS
# Port delays count from the clock at a register of the bank, not at the clock port, because the units
# on the far side hang on the same tree and are balanced with it. Any register serves, as the tree is
# built to a skew limit. Every port faces registers of the shared units or the AXI peer, so each side
# gets 30% of the period at most.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set max_port_delay [expr {$clock_period * 0.30}]
set bank_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock core_clk -reference_pin $reference_pin -max $max_port_delay $bank_inputs
set_output_delay -clock core_clk -reference_pin $reference_pin -max $max_port_delay [all_outputs]

# MINIMUM PORT DELAYS
# Each group takes the shortest path between its ports and the registers of the unit across them, from
# the full build's netlist at BC with ideal clocks and no wires (make port-delays), rounded toward the
# stricter side. A minimum output delay is that path less the far register's hold time, so it is
# negative where the far side is a macro. Ports that no group names take the strictest figure.
set_input_delay -clock core_clk -reference_pin $reference_pin -min 20 $bank_inputs
set_output_delay -clock core_clk -reference_pin $reference_pin -min -33 [all_outputs]

# Some router inputs follow the bank's own outputs (the line-data read entry), and the reset net is not
# buffered in the full build, so these take the earliest register output of any group or less.
foreach {ports delay} {
  ing_*   30
  dec_*   35
  swp_*   31
  rcfg_*  50
  reg_*   37
  byp_*   31
  rtr_*   24
  rst_n   24
} {
  set_input_delay -clock core_clk -reference_pin $reference_pin -min $delay [get_ports -quiet $ports]
}
# The router passes each core's SNP ready to the bank through one gate, so those inputs keep the node's
# own minimum input delay.
set_input_delay -clock core_clk -reference_pin $reference_pin -min 20 [get_ports -quiet rtr_snp_snp_ready*]

# Outputs into the bypass unit reach the write port of its RAM macro, whose hold time is 50 ps. Every
# other group takes the figure of the router, the latest of them, because some outputs lead into logic
# of the top that the trace could not follow to its unit.
foreach ports {*_ing_* *_swp_* *_rcfg_* *_rtr_*} {
  set_output_delay -clock core_clk -reference_pin $reference_pin -min 5 [get_ports -quiet $ports]
}
# Some outputs into the register block reach its registers through a short path (a hold requirement of
# +1.6 ps), so that group takes its own, stricter figure.
set_output_delay -clock core_clk -reference_pin $reference_pin -min -2 [get_ports -quiet {*_reg_* bank_err*}]

# AXI MEMORY PORTS
# The AXI master faces the AXI peer through the node's own ports, so it keeps the port delays of the
# node's constraints.
set_input_delay -clock core_clk -reference_pin $reference_pin -min 20 \
  [get_ports -filter "direction == input" m_axi_*]
set_output_delay -clock core_clk -reference_pin $reference_pin -min 20 \
  [get_ports -filter "direction == output" m_axi_*]

set_load 2 [all_outputs]
