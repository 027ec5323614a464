# Setup timing of one engine module at the slow corner after a quick placement and fanout repair
set build $::env(ENG_SYN_BUILD)
set top $::env(ENG_SYN_TOP)
set platform $::env(ENG_PLATFORM_DIR)
set_thread_count 4

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeregfile_128x64.lef
foreach lib [glob $build/lib/*.lib] {
  read_liberty $lib
}
read_verilog $build/$top.v
link_design $top
set ::env(DESIGN_NAME) $top
read_sdc syn/engine/constraint.sdc
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Floorplan and a coarse placement
# Pins are spread round the edge, so a port path carries a wire of up to half the block. Placement
# stops at 30 % overflow, which is enough to place the buffers of a fanout tree.
initialize_floorplan -utilization 50 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5
global_placement -skip_initial_place -overflow 0.3 -density 0.6 -pad_left 0 -pad_right 0
estimate_parasitics -placement

# Fanout repair
repair_design -max_wire_length 100
estimate_parasitics -placement
write_db $build/$top.odb

puts "SECTION design"
report_design_area
report_wns
report_tns
set registers_in [all_registers -data_pins]
set registers_out [all_registers -clock_pins]
foreach macro [get_cells -quiet -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    lappend registers_in $pin
  }
  foreach pin [get_pins -of_objects $macro -filter "direction == output"] {
    lappend registers_out $pin
  }
}
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set fields {fanout cap slew}
foreach {kind from to} [list \
    "register to register" $registers_out $registers_in \
    "input to register" $inputs $registers_in \
    "register to output" $registers_out [all_outputs] \
    "input to output" $inputs [all_outputs]] {
  puts "SECTION $kind"
  report_checks -path_delay max -digits 1 -fields $fields -from $from -to $to
}

# Every output that a combinational path reaches from an input, with its worst input
puts "SECTION input to output, every output"
report_checks -path_delay max -digits 1 -from $inputs -to [all_outputs] -group_path_count 1000 \
  -endpoint_path_count 1 -format summary
puts "SECTION end"
