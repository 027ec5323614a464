-f rtl/common.f
-f rtl/engine/mmul.f
-f rtl/engine/datapath.f
-f rtl/engine/engine.f
-f rtl/host/dispatch.f
rtl/host/msl_entropy.sv
-f rtl/rot/rot.f
