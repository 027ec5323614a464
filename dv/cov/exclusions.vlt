`verilator_config

// The testbenches and models are not the design, and their line counters slow every run
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"

// Checker modules hold assertions and their bookkeeping only. Their cover properties stay counted.
coverage_off -file "rtl/chk/*"

// Verilator 5.052 never counts an if, else or case arm whose statements hold a return, so the
// report sets such arms aside and gives their number per unit. No setting here can select them.
