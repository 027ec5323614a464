# Synthesis to ASAP7 RVT cells at the slow corner, hierarchy kept so that every unit is counted
yosys -import

set build $::env(SYN_BUILD)
set top $::env(SYN_TOP)
set sources $::env(SYN_SOURCES)
set seq_lib [lindex [glob $build/lib/*SEQ_RVT_SS*.lib] 0]
set libs {}
foreach group {SIMPLE INVBUF AO OA} {
  lappend libs [lindex [glob $build/lib/${group}_*.lib] 0]
}

# RAM macros are black boxes taken from their Liberty files
foreach macro $::env(SYN_MACROS) {
  read_liberty -lib $build/lib/$macro.lib
}

set slang_args [list -DMSL_ASAP7_MACROS --keep-hierarchy -I rtl/pkg --top $top]
if {$top ne "msl_pke"} {
  lappend slang_args --allow-toplevel-iface-ports
}
read_slang {*}$slang_args {*}$sources
hierarchy -check -top $top

# The engines are identical, so every engine instance takes the first one's module and it
# is synthesized once
tee -q -o $build/modules.txt ls
set handle [open $build/modules.txt]
set engines [lsort [regexp -all -inline {msl_engine\$\S+} [read $handle]]]
close $handle
if {[llength $engines] > 1} {
  chtype -set [lindex $engines 0] $top/t:msl_engine\$*
  hierarchy -top $top
}

synth -top $top -noshare -run begin:fine
memory_map
opt -full
techmap
opt -fast
dfflibmap -liberty $seq_lib

# Buffering inside ABC stops on this library set, so the plain mapper runs and the
# netlist is timed without fanout repair
set abc_args [list -D 2500 -script "+strash;dc2;strash;dch,-f;map,-D,2500"]
foreach lib $libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args
opt_clean
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
autoname t:DFF*

tee -q -o $build/stat.json stat -json
tee -o $build/stat.txt stat
write_verilog -noattr $build/netlist.v
