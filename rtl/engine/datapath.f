rtl/engine/msl_addsub_pkg.sv
rtl/engine/msl_addsub_prefix.sv
rtl/engine/msl_addsub_arith.sv
rtl/engine/msl_addsub_slots.sv
rtl/engine/msl_addsub_step.sv
rtl/engine/msl_addsub.sv
rtl/engine/msl_opram.sv
rtl/engine/msl_scalar_add.sv
rtl/engine/msl_scalar.sv
