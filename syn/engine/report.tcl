# Setup timing of msl_engine after global placement and the flow's repair, with the worst path of every unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_4_place_resized.odb 2_floorplan.sdc
estimate_parasitics -placement

puts "SECTION design"
report_wns
report_tns
report_design_area
report_checks -path_delay max -digits 1

# Units are the first level of the flattened hierarchy
proc unit_of {name} {
  if {[regexp {^([^./]+)[./]} $name -> unit]} {
    return $unit
  }
  return top
}

array set unit_cells {}
array set unit_flops {}
array set unit_macros {}
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  set ref [get_property $cell ref_name]
  foreach counter {unit_cells unit_flops unit_macros} {
    if {![info exists ${counter}($unit)]} {
      set ${counter}($unit) 0
    }
  }
  incr unit_cells($unit)
  if {[string match DFF* $ref]} {
    incr unit_flops($unit)
  }
  if {[string match fake* $ref]} {
    incr unit_macros($unit)
  }
}
foreach unit [lsort [array names unit_cells]] {
  puts "CELLS $unit $unit_cells($unit) $unit_flops($unit) $unit_macros($unit)"
}

set endpoints [all_registers -data_pins]
foreach macro [get_cells -quiet -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    lappend endpoints $pin
  }
}
array set unit_pins {}
foreach pin $endpoints {
  set unit [unit_of [get_full_name $pin]]
  lappend unit_pins($unit) $pin
}
foreach unit [lsort [array names unit_pins]] {
  puts "SECTION unit $unit endpoints [llength $unit_pins($unit)]"
  report_checks -path_delay max -digits 1 -to $unit_pins($unit)
}
puts "SECTION end"
