# Setup timing of one synthesized multiplier module at 2.5 ns, slow corner
set build $::env(MMUL_SYN_BUILD)
set top $::env(MMUL_SYN_TOP)
foreach lib [glob $build/lib/*.lib] {
  read_liberty $lib
}
read_verilog $build/$top.v
link_design $top
# Clock and port budgets of the units, so a module's ports get the same half period as a unit's
set ::env(DESIGN_NAME) $top
source [file join [file dirname [info script]] .. engine constraint.sdc]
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

# Stage ends of the quotient loop in its shell, each register group timed on its own. Synthesis
# may name a register's output after the digit-product inputs it drives, so each group lists the
# names its nets can take.
if {$top == "msl_mmul_quot_syn"} {
  foreach {stage patterns} {
    "quotient stage 1 (t0 resolved)" {"u_quot.t0_q*" "u_quot.g_row*.u_digit.op_x*"}
    "quotient stage 2 (t0 * n' digit products)" {"u_quot.partial_q*"}
    "a * c digit products" {"u_a_times_c.partial_q*"}
    "quotient stage 3 (reduction, add, select into the lane register)" {"lane_m*"}
  } {
    set ends {}
    foreach pattern $patterns {
      foreach pin [get_pins -quiet -of_objects [get_nets -quiet $pattern] -filter "direction == output"] {
        lappend ends [get_pins "[get_full_name [get_cells -of_objects $pin]]/D"]
      }
    }
    if {[llength $ends] == 0} {
      puts "$stage: no registers found"
      exit 1
    }
    puts "$stage, [llength $ends] registers"
    report_checks -path_delay max -digits 1 -to $ends -format summary
  }
}
