# Setup timing of the unplaced netlist at 2.5 ns, slow corner, with the worst path of every unit
set build $::env(SYN_BUILD)
set top $::env(SYN_TOP)
foreach lib [glob $build/lib/*.lib] {
  read_liberty $lib
}
read_verilog $build/netlist.v
link_design $top

create_clock -name clk -period 2500 [get_ports clk]
set_input_delay 500 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 500 -clock clk [all_outputs]
set_load 2 [all_outputs]

# Resets are unbuffered before placement, so only data pins are timed
set_false_path -from [get_ports rst_n]

puts "SECTION design"
report_wns
report_tns
report_checks -path_delay max -digits 1

# Endpoints by unit: the first level of the hierarchy, and the second inside an engine
set endpoints [all_registers -data_pins]
foreach macro [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    lappend endpoints $pin
  }
}
array set unit_pins {}
foreach pin $endpoints {
  set parts [split [get_full_name $pin] /]
  if {[llength $parts] < 3} {
    set unit top
  } elseif {[string match *u_engine* [lindex $parts 0]] && [llength $parts] >= 4} {
    set unit "[lindex $parts 0]/[lindex $parts 1]"
  } else {
    set unit [lindex $parts 0]
  }
  lappend unit_pins($unit) $pin
}
foreach unit [lsort [array names unit_pins]] {
  puts "SECTION unit $unit endpoints [llength $unit_pins($unit)]"
  report_checks -path_delay max -digits 1 -to $unit_pins($unit)
}
puts "SECTION end"
