`verilator_config

// The testbenches and models are not the design, and their line counters slow every run
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"

// Checker modules hold assertions and their bookkeeping only. Their cover properties stay counted.
coverage_off -file "rtl/chk/*"

// An if, else or case arm whose statements hold a return is never counted by Verilator 5.052, so
// the report sets such arms aside and gives their number per unit. No setting here selects them.
