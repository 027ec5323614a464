rtl/chk/msl_rot_regs_chk.sv
rtl/chk/msl_rot_fuse_chk.sv
rtl/chk/msl_rot_window_chk.sv
rtl/chk/msl_rot_stage_rd_chk.sv
