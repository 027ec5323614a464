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

# Only registers and macros keep their hierarchical names after the flow's flattening, so cells are
# counted for the design and flops and macros per unit
array set unit_flops {}
array set unit_macros {}
set cell_count 0
foreach cell [get_cells *] {
  incr cell_count
  set ref [get_property $cell ref_name]
  set counter ""
  if {[string match DFF* $ref]} {
    set counter unit_flops
  } elseif {[string match fake* $ref]} {
    set counter unit_macros
  }
  if {$counter ne ""} {
    set unit [unit_of [get_full_name $cell]]
    foreach name {unit_flops unit_macros} {
      if {![info exists ${name}($unit)]} {
        set ${name}($unit) 0
      }
    }
    incr ${counter}($unit)
  }
}
puts "CELLS total $cell_count"
foreach unit [lsort [array names unit_flops]] {
  puts "UNIT $unit $unit_flops($unit) $unit_macros($unit)"
}

set endpoints [all_registers -data_pins]
foreach macro [get_cells -quiet -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    lappend endpoints $pin
  }
}
array set unit_pins {}
foreach pin $endpoints {
  regsub {/[^/]+$} [get_full_name $pin] {} instance
  set unit [unit_of $instance]
  lappend unit_pins($unit) $pin
}
foreach unit [lsort [array names unit_pins]] {
  puts "SECTION unit $unit endpoints [llength $unit_pins($unit)]"
  report_checks -path_delay max -digits 1 -to $unit_pins($unit)
}
puts "SECTION end"
