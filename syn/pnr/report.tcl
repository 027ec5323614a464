# Setup and hold at each corner of a unit, on extracted parasitics after routing
# The global route step also runs this as its last hook, on the parasitics of its own route,
# because a global route read back from the database cannot give them.
set routed [expr {[[ord::get_db] getChip] eq "NULL"}]
if {$routed} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

puts "SECTION design"
report_design_area

# The worst path of each check, then every violating endpoint for the total
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    puts "SECTION $check $corner worst"
    report_checks -path_delay $delay -corner $corner -digits 1
    puts "SECTION $check $corner violators"
    report_checks -path_delay $delay -corner $corner -slack_max 0 -group_path_count 1000000 \
      -endpoint_path_count 1 -format end -digits 1
  }
}

# Signal nets with two or more pins and no wire
if {$routed} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts "SECTION routing"
  puts "UNROUTED $unrouted"
}
puts "SECTION end"
