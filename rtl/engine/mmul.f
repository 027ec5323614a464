rtl/engine/msl_mmul_pkg.sv
rtl/engine/msl_mmul_csa.sv
rtl/engine/msl_mmul_add.sv
rtl/engine/msl_mmul_digit.sv
rtl/engine/msl_mmul_lane.sv
rtl/engine/msl_mmul_t0.sv
rtl/engine/msl_mmul_quot.sv
rtl/engine/msl_mmul_low.sv
rtl/engine/msl_mmul_head.sv
rtl/engine/msl_mmul_acc.sv
rtl/engine/msl_mmul_resolve.sv
rtl/engine/msl_mmul_load.sv
rtl/engine/msl_mmul_drain.sv
rtl/engine/msl_mmul_rows.sv
rtl/engine/msl_mmul_slots.sv
rtl/engine/msl_mmul_copy.sv
rtl/engine/msl_mmul_prep.sv
rtl/engine/msl_mmul_store.sv
rtl/engine/msl_mmul_issue.sv
rtl/engine/msl_mmul.sv
