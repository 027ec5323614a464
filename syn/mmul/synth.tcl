# Synthesis of one multiplier module to ASAP7 RVT cells at the slow corner
yosys -import

set build $::env(MMUL_SYN_BUILD)
set top $::env(MMUL_SYN_TOP)
set seq_lib [lindex [glob $build/lib/*SEQ_RVT_SS*.lib] 0]
set libs {}
foreach group {SIMPLE INVBUF AO OA} {
  lappend libs [lindex [glob $build/lib/${group}_*.lib] 0]
}

# RAM wrappers map onto the register-file macro, which stays a black box with its own timing
read_liberty -lib [lindex [glob $build/lib/MACRO_*.lib] 0]
read_slang -DMSL_ASAP7_MACROS -f rtl/common.f -f rtl/engine/mmul.f syn/mmul/msl_mmul_syn.sv syn/mmul/msl_mmul_quot_syn.sv \
  syn/mmul/msl_mmul_head_syn.sv syn/mmul/msl_mmul_lane_syn.sv \
  --top $top -I rtl/pkg
hierarchy -top $top
synth -top $top -flatten -noshare -run begin:fine
memory_map
opt -full
techmap
opt -fast
dfflibmap -liberty $seq_lib
# The &nf mapper and ABC's buffering stop on this library set here, so the older mapper runs
# alone and the netlist is timed without fanout buffering.
set abc_script "+strash;dc2;strash;dch,-f;map,-D,2500"
set abc_args [list -D 2500 -script $abc_script]
foreach lib $libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args
opt_clean -purge
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $build/$top.cells.txt stat -liberty $seq_lib
write_verilog -noattr $build/$top.v
