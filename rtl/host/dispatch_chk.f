rtl/chk/msl_dispatch_chk.sv
rtl/chk/msl_keystore_track.sv
rtl/chk/msl_keystore_chk.sv
rtl/chk/msl_ram_1p_chk.sv
