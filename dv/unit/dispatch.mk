# Dispatcher and key store benches, and the top-level smoke test
DISPATCH_BUILD := $(BUILD)/dispatch
DISPATCH_SEED ?= 1
DISPATCH_PLUSARGS := +seed=$(DISPATCH_SEED) +verilator+rand+reset+2 +verilator+seed+$(DISPATCH_SEED)
# Loops of more than 2,000 statements stay loops: unrolled, the case loops
# of the bench multiply its code many times over.
# The DFG pass is off. Its temporaries are numbered across the design, so a
# one-line RTL change renamed them in the root header and every object was
# recompiled. Without it a mutant copy recompiles about two files and takes the
# rest from ccache. Every file loads the 85 MB precompiled header, so the files
# are kept large.
DISPATCH_VFLAGS := --cc --exe --main --timing --assert -O2 -Wno-fatal -j $(JOBS) --output-groups 0 \
                   --x-assign unique --x-initial unique --output-split 20000 --unroll-stmts 2000 -fno-dfg \
                   $(COVERAGE_VFLAGS)
# The files that hold only the initial-block coroutines are compiled at OPT_SLOW. Side by
# side this took 16 % off the build and added 24 % to the run.
DISPATCH_CFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
DISPATCH_TB := $(DISPATCH_BUILD)/obj_tb/Vtb_dispatch
DISPATCH_SOURCES := $(wildcard rtl/pkg/*.sv rtl/if/*.sv rtl/lib/*.sv rtl/host/msl_dispatch*.sv \
                    rtl/host/msl_keystore*.sv rtl/chk/msl_dispatch*.sv rtl/chk/msl_keystore*.sv \
                    dv/unit/dispatch/tb_*.sv dv/unit/dispatch/tb_*.svh dv/unit/dispatch/tb_dispatch.f)

TESTS += test-dispatch test-dispatch-one-engine test-keystore test-pke-smoke

.PHONY: test-dispatch test-dispatch-one-engine test-keystore test-pke-smoke dispatch-bench \
        dispatch-one-bench

# The bench lists its own program table in place of the microcode package,
# so that every pair of the specification can be staged against the model engine
$(DISPATCH_TB): $(DISPATCH_SOURCES) rtl/host/dispatch.f rtl/host/dispatch_chk.f
	$(VERILATOR) $(DISPATCH_VFLAGS) -Idv/unit/dispatch \
	  --top-module tb_dispatch -Mdir $(DISPATCH_BUILD)/obj_tb -o Vtb_dispatch rtl/lint/verilator.vlt \
	  -f dv/unit/dispatch/tb_dispatch.f -f rtl/lib/lib_chk.f -f rtl/host/dispatch.f -f rtl/host/dispatch_chk.f \
	  dv/unit/dispatch/tb_engine_model.sv dv/unit/dispatch/tb_dispatch.sv
	dv/unit/dispatch/build_bench.sh $(DISPATCH_BUILD)/obj_tb Vtb_dispatch $(JOBS) $(DISPATCH_CFLAGS)

# A failed build removes the binary, so the tests report it instead of running a stale one
dispatch-bench:
	@mkdir -p $(DISPATCH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh --time dispatch-bench \
	  $(MAKE) --no-print-directory $(DISPATCH_TB) > $(DISPATCH_BUILD)/build.log 2>&1 || rm -f $(DISPATCH_TB)

test-dispatch: dispatch-bench
	@scripts/run_test.sh $@ $(DISPATCH_TB) +group=dispatch $(DISPATCH_PLUSARGS) $(call coverage_file,$@)

# The same bench on a one-engine dispatcher, whose program table also lists
# EC_KEYGEN on P-384
DISPATCH_ONE_TB := $(DISPATCH_BUILD)/obj_one/Vtb_dispatch

$(DISPATCH_ONE_TB): $(DISPATCH_SOURCES) rtl/host/dispatch.f rtl/host/dispatch_chk.f
	$(VERILATOR) $(DISPATCH_VFLAGS) -Idv/unit/dispatch -GNUM_ENGINES=1 +define+TB_KEYGEN_P384 \
	  --top-module tb_dispatch -Mdir $(DISPATCH_BUILD)/obj_one -o Vtb_dispatch rtl/lint/verilator.vlt \
	  -f dv/unit/dispatch/tb_dispatch.f -f rtl/lib/lib_chk.f -f rtl/host/dispatch.f -f rtl/host/dispatch_chk.f \
	  dv/unit/dispatch/tb_engine_model.sv dv/unit/dispatch/tb_dispatch.sv
	dv/unit/dispatch/build_bench.sh $(DISPATCH_BUILD)/obj_one Vtb_dispatch $(JOBS) $(DISPATCH_CFLAGS)

dispatch-one-bench:
	@mkdir -p $(DISPATCH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh --time dispatch-one-bench \
	  $(MAKE) --no-print-directory $(DISPATCH_ONE_TB) > $(DISPATCH_BUILD)/build_one.log 2>&1 || rm -f $(DISPATCH_ONE_TB)

test-dispatch-one-engine: dispatch-one-bench
	@scripts/run_test.sh $@ $(DISPATCH_ONE_TB) +group=dispatch $(DISPATCH_PLUSARGS) $(call coverage_file,$@)

test-keystore: dispatch-bench
	@scripts/run_test.sh $@ $(DISPATCH_TB) +group=keystore $(DISPATCH_PLUSARGS) $(call coverage_file,$@)

# The smoke test runs on the top-level testbench build, so msl_pke is built once
test-pke-smoke: top-bench
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_BUILD=0 TOP_TB_HEADER=0 TOP_TB_PLUSARGS="" \
	  scripts/run_test.sh $@ dv/tb/run_top.sh $(TOP_TB_DIR) $(TOP_TB_SEED) smoke
