# Setup timing of one synthesized multiplier module at 2.5 ns, slow corner
set build $::env(MMUL_SYN_BUILD)
set top $::env(MMUL_SYN_TOP)
foreach lib [glob $build/lib/*.lib] {
  read_liberty $lib
}
read_verilog $build/$top.v
link_design $top
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay 500 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 500 -clock clk [all_outputs]
set_load 2 [all_outputs]
# Reset and clear are unbuffered before placement, so only data pins are timed here.
foreach port {rst_n clear abort} {
  set pins [get_ports -quiet $port]
  if {[llength $pins] > 0} {
    set_false_path -from $pins
  }
}
report_checks -path_delay max -digits 1
report_wns
report_tns
puts "register to register"
report_checks -path_delay max -digits 1 -from [all_registers -clock_pins] -to [all_registers -data_pins]

# Stage ends of the quotient loop in its shell, each register group timed on its own
if {$top == "msl_mmul_quot_syn"} {
  foreach {stage pattern} {
    "quotient stage 1 (t0 resolved)" "u_quot.t0_q*"
    "quotient stage 2 (t0 * n' digit products)" "u_quot.partial_q*"
    "a * c digit products" "u_a_times_c.partial_q*"
    "quotient stage 3 (reduction, add, select into the lane register)" "lane_m*"
  } {
    set ends {}
    foreach pin [get_pins -of_objects [get_nets $pattern] -filter "direction == output"] {
      lappend ends [get_pins "[get_full_name [get_cells -of_objects $pin]]/D"]
    }
    if {[llength $ends] == 0} {
      puts "$stage: no registers found"
      exit 1
    }
    puts "$stage, [llength $ends] registers"
    report_checks -path_delay max -digits 1 -to $ends -format summary
  }
}
