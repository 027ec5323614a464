-f rtl/lib/lib_chk.f
-f rtl/engine/mmul_chk.f
-f rtl/engine/datapath_chk.f
-f rtl/engine/engine_chk.f
rtl/chk/msl_dispatch_chk.sv
rtl/chk/msl_keystore_track.sv
rtl/chk/msl_keystore_chk.sv
rtl/chk/msl_ram_1p_chk.sv
rtl/chk/msl_entropy_chk.sv
-f rtl/rot/rot_chk.f
