rtl/chk/msl_regs_chk.sv
rtl/chk/msl_regs_fnrst_chk.sv
rtl/chk/msl_qm_progress.sv
rtl/chk/msl_qm_chk.sv
rtl/chk/msl_qm_table_chk.sv
rtl/chk/msl_qm_cpl_chk.sv
rtl/chk/msl_qm_queues_chk.sv
