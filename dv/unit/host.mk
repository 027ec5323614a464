HOST_BUILD := $(BUILD)/host
HOST_SEED ?= 1
HOST_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(HOST_SEED)
# The runs take seconds, so the model is compiled at -O0 and only the shared runtime at -O1.
# Without the DFG pass a one-line RTL change leaves the other objects as they were, for ccache.
# OPT_SLOW repeats the -fno-inline of -O0. With equal commands ccache keeps one precompiled header
# for both halves, and GCC writes a different one each time, so half of a mutant copy missed.
HOST_VFLAGS := --cc --exe --main --timing --assert -O2 -Wno-fatal -j $(JOBS) --output-groups 0 \
               --x-assign unique --x-initial unique -fno-dfg -Irtl/pkg $(COVERAGE_VFLAGS)
HOST_CFLAGS := OPT_FAST=-O0 "OPT_SLOW=-O0 -fno-inline" OPT_GLOBAL=-O1
HOST_RTL := -f rtl/common.f -f rtl/host/regs_qm.f -f rtl/host/regs_qm_chk.f

TESTS += test-regs test-qm

.PHONY: test-regs test-qm

$(HOST_BUILD)/regs/Vtb_regs: dv/unit/host/tb_regs.sv $(wildcard rtl/host/*.sv rtl/chk/msl_regs*.sv)
	@mkdir -p $(HOST_BUILD)/regs
	$(VERILATOR) $(HOST_VFLAGS) --Mdir $(HOST_BUILD)/regs --top-module tb_regs $(HOST_RTL) \
	  dv/unit/host/tb_regs.sv -o Vtb_regs
	dv/unit/dispatch/build_bench.sh $(HOST_BUILD)/regs Vtb_regs $(JOBS) $(HOST_CFLAGS)

$(HOST_BUILD)/qm/Vtb_qm: dv/unit/host/tb_qm.sv dv/unit/host/tb_qm_tests.svh $(wildcard rtl/host/*.sv rtl/chk/msl_qm*.sv)
	@mkdir -p $(HOST_BUILD)/qm
	$(VERILATOR) $(HOST_VFLAGS) --Mdir $(HOST_BUILD)/qm --top-module tb_qm -Idv/unit/host $(HOST_RTL) \
	  dv/unit/host/tb_qm.sv -o Vtb_qm
	dv/unit/dispatch/build_bench.sh $(HOST_BUILD)/qm Vtb_qm $(JOBS) $(HOST_CFLAGS)

test-regs:
	@scripts/run_test.sh test-regs bash -c '$(MAKE) --no-print-directory $(HOST_BUILD)/regs/Vtb_regs && $(HOST_BUILD)/regs/Vtb_regs $(HOST_PLUSARGS) $(call coverage_file,test-regs)'

test-qm:
	@scripts/run_test.sh test-qm bash -c '$(MAKE) --no-print-directory $(HOST_BUILD)/qm/Vtb_qm && $(HOST_BUILD)/qm/Vtb_qm +seed=$(HOST_SEED) $(HOST_PLUSARGS) $(call coverage_file,test-qm)'
