rtl/pkg/msl_pkg.sv
rtl/pkg/msl_curve_pkg.sv
dv/unit/dispatch/tb_ucode_pkg.sv
dv/unit/dispatch/tb_dispatch_pkg.sv
rtl/if/msl_fnrst_if.sv
rtl/if/msl_qcfg_if.sv
rtl/if/msl_dma_rd_if.sv
rtl/if/msl_dma_wr_if.sv
rtl/if/msl_job_if.sv
rtl/if/msl_stream_if.sv
rtl/if/msl_key_if.sv
rtl/if/msl_eng_if.sv
rtl/if/msl_ram_port_if.sv
rtl/if/msl_unit_if.sv
rtl/if/msl_fwd_if.sv
rtl/if/msl_modc_if.sv
rtl/if/msl_digit_if.sv
-f rtl/lib/lib.f
