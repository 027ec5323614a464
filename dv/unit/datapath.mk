# Unit benches of the operand RAM, the add/subtract unit and the scalar unit
DATAPATH_BUILD := $(BUILD)/datapath
DATAPATH_SEED ?= 1
DATAPATH_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(DATAPATH_SEED)
# Output files are not grouped, so that a mutant rebuild takes all but one object from the compiler
# cache. The runs take a few seconds, so the build is what counts. Nothing is optimized and loops
# are not unrolled, which shortens the C++. Rolled loops read as latches to Verilator, so that
# warning is left to the lint targets.
DATAPATH_VFLAGS := --binary --timing --assert -O2 -Wno-fatal -Wno-LATCH -j $(JOBS) --output-groups 0 \
                   --unroll-count 1 --x-assign unique --x-initial unique \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Irtl/pkg $(COVERAGE_VFLAGS)
DATAPATH_RTL := -f rtl/common.f -f rtl/lib/lib_chk.f -f rtl/engine/datapath.f \
                -f rtl/engine/datapath_chk.f

TESTS += test-addsub test-addsub-w16 test-opram test-scalar test-scalar-w16

.PHONY: test-addsub test-addsub-w16 test-opram test-scalar test-scalar-w16

# Cases and expected results come from Python integers
test-addsub:
	@mkdir -p $(DATAPATH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  python3 dv/unit/datapath/gen_addsub.py --word-bits 64 --seed $(DATAPATH_SEED) \
	    --out $(DATAPATH_BUILD)/addsub_w64.txt && \
	  $(VERILATOR) $(DATAPATH_VFLAGS) --top-module tb_addsub --Mdir $(DATAPATH_BUILD)/addsub_w64 \
	    -o tb_addsub $(DATAPATH_RTL) dv/unit/datapath/tb_addsub.sv && \
	  $(DATAPATH_BUILD)/addsub_w64/tb_addsub +cases=$(DATAPATH_BUILD)/addsub_w64.txt $(DATAPATH_PLUSARGS) $(call coverage_file,$@) && \
	  $(DATAPATH_BUILD)/addsub_w64/tb_addsub +cases=$(DATAPATH_BUILD)/addsub_w64.txt $(DATAPATH_PLUSARGS) +noise=40 \
	    $(call coverage_file,$@-noise)'

test-addsub-w16:
	@mkdir -p $(DATAPATH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  python3 dv/unit/datapath/gen_addsub.py --word-bits 16 --seed $(DATAPATH_SEED) \
	    --out $(DATAPATH_BUILD)/addsub_w16.txt && \
	  $(VERILATOR) $(DATAPATH_VFLAGS) -DTB_WORD_BITS=16 --top-module tb_addsub \
	    --Mdir $(DATAPATH_BUILD)/addsub_w16 -o tb_addsub $(DATAPATH_RTL) dv/unit/datapath/tb_addsub.sv && \
	  $(DATAPATH_BUILD)/addsub_w16/tb_addsub +cases=$(DATAPATH_BUILD)/addsub_w16.txt $(DATAPATH_PLUSARGS) $(call coverage_file,$@) && \
	  $(DATAPATH_BUILD)/addsub_w16/tb_addsub +cases=$(DATAPATH_BUILD)/addsub_w16.txt $(DATAPATH_PLUSARGS) +noise=40 \
	    $(call coverage_file,$@-noise)'

test-opram:
	@mkdir -p $(DATAPATH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  $(VERILATOR) $(DATAPATH_VFLAGS) --top-module tb_opram --Mdir $(DATAPATH_BUILD)/opram \
	    -o tb_opram $(DATAPATH_RTL) dv/unit/datapath/tb_opram.sv && \
	  $(DATAPATH_BUILD)/opram/tb_opram +seed=$(DATAPATH_SEED) $(DATAPATH_PLUSARGS) $(call coverage_file,$@)'

test-scalar:
	@mkdir -p $(DATAPATH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  python3 dv/unit/datapath/gen_scalar.py --word-bits 64 --seed $(DATAPATH_SEED) \
	    --out $(DATAPATH_BUILD)/scalar.txt && \
	  $(VERILATOR) $(DATAPATH_VFLAGS) --top-module tb_scalar --Mdir $(DATAPATH_BUILD)/scalar \
	    -o tb_scalar $(DATAPATH_RTL) dv/unit/datapath/tb_scalar.sv && \
	  $(DATAPATH_BUILD)/scalar/tb_scalar +cases=$(DATAPATH_BUILD)/scalar.txt $(DATAPATH_PLUSARGS) $(call coverage_file,$@)'

test-scalar-w16:
	@mkdir -p $(DATAPATH_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  python3 dv/unit/datapath/gen_scalar.py --word-bits 16 --seed $(DATAPATH_SEED) \
	    --out $(DATAPATH_BUILD)/scalar_w16.txt && \
	  $(VERILATOR) $(DATAPATH_VFLAGS) -DTB_WORD_BITS=16 --top-module tb_scalar \
	    --Mdir $(DATAPATH_BUILD)/scalar_w16 -o tb_scalar $(DATAPATH_RTL) dv/unit/datapath/tb_scalar.sv && \
	  $(DATAPATH_BUILD)/scalar_w16/tb_scalar +cases=$(DATAPATH_BUILD)/scalar_w16.txt $(DATAPATH_PLUSARGS) $(call coverage_file,$@)'
