current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay [expr {$clk_period * 0.2}] -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay [expr {$clk_period * 0.2}] -clock clk [all_outputs]
