rtl/host/msl_dispatch_pkg.sv
rtl/host/msl_dispatch_range.sv
rtl/host/msl_dispatch_bound.sv
rtl/host/msl_dispatch_decode.sv
rtl/host/msl_dispatch_queue.sv
rtl/host/msl_dispatch_stage.sv
rtl/host/msl_dispatch_ctx.sv
rtl/host/msl_dispatch_unload.sv
rtl/host/msl_dispatch.sv
rtl/host/msl_keystore.sv
