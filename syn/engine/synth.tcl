# Synthesis of one engine module to ASAP7 RVT cells at the slow corner, flattened
yosys -import

set build $::env(ENG_SYN_BUILD)
set top $::env(ENG_SYN_TOP)
set seq_lib [lindex [glob $build/lib/*SEQ_RVT_SS*.lib] 0]
set libs {}
foreach group {SIMPLE INVBUF AO OA} {
  lappend libs [lindex [glob $build/lib/${group}_*.lib] 0]
}

read_liberty -lib [lindex [glob $build/lib/MACRO_*.lib] 0]
read_slang -DMSL_ASAP7_MACROS --allow-toplevel-iface-ports -f rtl/common.f -f rtl/engine/mmul.f \
  -f rtl/engine/datapath.f -f rtl/engine/engine.f syn/engine/msl_addsub_syn.sv syn/engine/msl_scalar_syn.sv \
  syn/engine/msl_seq_syn.sv --top $top -I rtl/pkg
hierarchy -check -top $top
synth -top $top -flatten -noshare -run begin:fine
memory_map
opt -full
techmap
opt -fast
dfflibmap -liberty $seq_lib

# Plain mapper, as for the other units. Fanout is repaired after placement. Note that dc2
# folds a parallel-prefix carry back into a ripple when the unloaded estimate meets -D, so
# ENG_ABC_SCRIPT can name another script to compare.
set abc_script "+strash;dc2;strash;dch,-f;map,-D,2500"
if {[info exists ::env(ENG_ABC_SCRIPT)] && $::env(ENG_ABC_SCRIPT) ne ""} {
  set abc_script $::env(ENG_ABC_SCRIPT)
}
set abc_args [list -D 2500 -script $abc_script]
foreach lib $libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args
opt_clean -purge
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
autoname t:DFF*
tee -o $build/$top.cells.txt stat -liberty $seq_lib
write_verilog -noattr $build/$top.v
