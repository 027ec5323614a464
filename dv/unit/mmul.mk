# Unit testbench of the Montgomery multiplier, at 64-bit words and eight lanes and at 16-bit words and two lanes
MMUL_BUILD := $(BUILD)/mmul
MMUL_SEED ?= 1
MMUL_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(MMUL_SEED)
MMUL_SOURCES := $(shell cat rtl/common.f rtl/lib/lib.f rtl/pkg/engine_pkgs.f rtl/engine/mmul.f rtl/engine/mmul_chk.f 2>/dev/null | grep -v '^-f') \
                dv/unit/mmul/tb_mmul.sv dv/unit/mmul/mmul_dpi.c
# Loops are not unrolled and per-cycle code is compiled at -Og. Unrolled, the bench is 31 MB
# of C++ and compiles in about 200 CPU-s at -O0. Rolled, it is 13 MB and compiles in 120 CPU-s
# at -O0, 130 at -Og and 250 at -O1, and the w64 run takes 61, 12 and 8 s. The bound build runs
# for 2 s, so it stays at -O0. Rolled loops in the multiplier's adder trees read as latches to
# Verilator, so that warning is off here and left to the lint targets.
MMUL_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-LATCH -j $(JOBS) --output-groups 0 \
               --unroll-count 1 --x-assign unique --x-initial unique -Irtl/pkg -LDFLAGS -lcrypto \
               --top-module tb_mmul $(COVERAGE_VFLAGS)
MMUL_OPT := -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O0"
MMUL_BOUND_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Output bound cases, in a file of their own
MMUL_SOURCES += dv/unit/mmul/tb_mmul_bound.svh dv/unit/mmul/tb_mmul_stream.svh
MMUL_VFLAGS += -Idv/unit/mmul

TESTS += test-mmul test-mmul-w16

$(MMUL_BUILD)/w64/tb_mmul: $(MMUL_SOURCES)
	$(VERILATOR) $(MMUL_VFLAGS) $(MMUL_OPT) -f rtl/common.f -f rtl/engine/mmul.f -f rtl/engine/mmul_chk.f rtl/chk/msl_fifo_chk.sv rtl/chk/msl_ram_1r1w_chk.sv \
	  dv/unit/mmul/tb_mmul.sv dv/unit/mmul/mmul_dpi.c -GWORD_BITS=64 -GLANES=8 \
	  -Mdir $(MMUL_BUILD)/w64 -o tb_mmul >$(MMUL_BUILD)/build-w64.log 2>&1 || (tail -40 $(MMUL_BUILD)/build-w64.log; false)

$(MMUL_BUILD)/w16/tb_mmul: $(MMUL_SOURCES)
	$(VERILATOR) $(MMUL_VFLAGS) $(MMUL_OPT) -f rtl/common.f -f rtl/engine/mmul.f -f rtl/engine/mmul_chk.f rtl/chk/msl_fifo_chk.sv rtl/chk/msl_ram_1r1w_chk.sv \
	  dv/unit/mmul/tb_mmul.sv dv/unit/mmul/mmul_dpi.c -GWORD_BITS=16 -GLANES=2 \
	  -Mdir $(MMUL_BUILD)/w16 -o tb_mmul >$(MMUL_BUILD)/build-w16.log 2>&1 || (tail -40 $(MMUL_BUILD)/build-w16.log; false)

.PHONY: test-mmul test-mmul-w16
test-mmul:
	@mkdir -p $(MMUL_BUILD)
	@scripts/run_test.sh $@ bash -c '$(MAKE) --no-print-directory $(MMUL_BUILD)/w64/tb_mmul && $(MMUL_BUILD)/w64/tb_mmul $(MMUL_PLUSARGS) $(call coverage_file,$@)'

test-mmul-w16:
	@mkdir -p $(MMUL_BUILD)
	@scripts/run_test.sh $@ bash -c '$(MAKE) --no-print-directory $(MMUL_BUILD)/w16/tb_mmul && $(MMUL_BUILD)/w16/tb_mmul $(MMUL_PLUSARGS) $(call coverage_file,$@)'

# Four small slots of four words and no large slot, at 16-bit words and two lanes. The slots fill
# the operand, result and accumulator stores exactly, so the last slot's rows end at the top of
# each store.
MMUL_BOUND_PARAMS := -GWORD_BITS=16 -GLANES=2 -GSMALL_SLOTS=4 -GSMALL_WORDS=4 -GLARGE_SLOTS=0 -GMAX_WORDS=4 \
                     -DMMUL_BOUND

TESTS += test-mmul-bound

$(MMUL_BUILD)/bound/tb_mmul: $(MMUL_SOURCES)
	$(VERILATOR) $(MMUL_VFLAGS) $(MMUL_BOUND_OPT) -f rtl/common.f -f rtl/engine/mmul.f -f rtl/engine/mmul_chk.f rtl/chk/msl_fifo_chk.sv rtl/chk/msl_ram_1r1w_chk.sv \
	  dv/unit/mmul/tb_mmul.sv dv/unit/mmul/mmul_dpi.c $(MMUL_BOUND_PARAMS) \
	  -Mdir $(MMUL_BUILD)/bound -o tb_mmul >$(MMUL_BUILD)/build-bound.log 2>&1 || (tail -40 $(MMUL_BUILD)/build-bound.log; false)

.PHONY: test-mmul-bound
test-mmul-bound:
	@mkdir -p $(MMUL_BUILD)
	@scripts/run_test.sh $@ bash -c '$(MAKE) --no-print-directory $(MMUL_BUILD)/bound/tb_mmul && $(MMUL_BUILD)/bound/tb_mmul +bound $(MMUL_PLUSARGS) $(call coverage_file,$@)'
