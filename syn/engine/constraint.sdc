current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every connection between units, and every top-level port, is split half and half, so the
# two sides of a port-to-port path sum to one period once the units are assembled. The
# minimum input delay covers the clock tree's insertion delay that the driving flops also
# see (about 250 ps on these units) plus clock to Q.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.5}] -clock clk $data_inputs
set_input_delay -min [expr {$clk_period * 0.12}] -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.5}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.02}] -clock clk [all_outputs]

# REGISTERED INTERFACES
# The reset, the reset bus and the queue configuration come straight from flops on the driving
# side (the chip's reset synchronizer for rst_n), so the driver keeps 20 % of the period, enough
# for the clock tree's insertion delay, clock to Q and an output buffer, and the receiver gets
# the rest.
set registered_patterns {rst_n fnrst.* fnrst_*.* qcfg.*}
set registered_inputs [get_ports -quiet -filter "direction == input" $registered_patterns]
set registered_outputs [get_ports -quiet -filter "direction == output" $registered_patterns]
if {[llength $registered_inputs] > 0} {
  set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $registered_inputs
}
if {[llength $registered_outputs] > 0} {
  set_output_delay -max [expr {$clk_period * 0.8}] -clock clk $registered_outputs
}
