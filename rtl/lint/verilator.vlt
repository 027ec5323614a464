`verilator_config
// Package constants are shared by every unit, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"
// Interfaces carry every field of a link, and some users of a link leave fields unread (a unit that never raises a compare flag)
lint_off -rule UNUSEDSIGNAL -file "rtl/if/*"
// 'abort' matches a C++ library name only, Verilator renames it in the generated model
lint_off -rule SYMRSVDWORD -file "rtl/if/msl_eng_if.sv" -match "*abort*"
// Checkers are bound with whole buses and each property reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "rtl/chk/*"
// The RAM checker arms its range checks after the first clock edge from a declared start value, because the wrapper has no reset
lint_off -rule PROCASSINIT -file "rtl/chk/msl_ram_1r1w_chk.sv"
// The occupancy bound is constant when DEPTH + 1 is a power of two, and kept for the other depths
lint_off -rule CMPCONST -file "rtl/chk/msl_fifo_chk.sv"
// The beat record is delayed whole into the window stage, which reads only some fields, and synthesis drops the rest
lint_off -rule UNUSEDSIGNAL -file "rtl/engine/msl_mmul.sv" -match "*win_info*"
// The loader queue's occupancy output is not needed, its ready is used instead
lint_off -rule UNUSEDSIGNAL -file "rtl/engine/msl_mmul_load.sv" -match "*queue_count*"
