rtl/rot/msl_rot_pkg.sv
rtl/rot/msl_rot_word_if.sv
rtl/rot/msl_rot_window.sv
rtl/rot/msl_rot_stage_rd.sv
rtl/rot/msl_rot_unload_wr.sv
rtl/rot/msl_rot_fuse.sv
rtl/rot/msl_rot_job_mux.sv
rtl/rot/msl_rot_regs.sv
rtl/rot/msl_pke_rot.sv
