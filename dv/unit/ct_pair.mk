# Two full-size engines signing side by side on different keys and entropy, control compared every cycle
CT_PAIR_DIR := $(BUILD)/ct_pair
CT_PAIR_SEED ?= 1
CT_PAIR_RTL := -f rtl/lib/lib_chk.f $(addprefix -f ,$(sort $(wildcard rtl/engine/*.f)))
# The run is short next to the build of two engines, so per-cycle code is compiled at -Og and
# loops are not unrolled. The three pairs simulate in 33 CPU-s against 29 at -O1, and the
# build took about 70 CPU-s against 128. Modules are not inlined, so both engines share one
# copy of the engine code. Rolled loops in the multiplier's adder trees read as latches to
# Verilator, so that warning is left to the lint targets.
CT_PAIR_VFLAGS := --binary --timing --assert -O2 --inline-mult 1 --unroll-count 1 -Wno-LATCH \
                  -LDFLAGS -lcrypto -j $(JOBS) \
                  -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                  --x-assign unique --x-initial unique --timescale 1ns/10ps -Wno-fatal \
                  -Irtl/pkg -Idv/common -Iformal

TESTS += test-ct-pair

.PHONY: test-ct-pair test-ct-pair-full

# One run of the bench on a pair set: short or full
define ct_pair_run
@mkdir -p $(CT_PAIR_DIR)
@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && \
  $(VERILATOR) $(CT_PAIR_VFLAGS) --top-module msl_ct_pair_tb --Mdir $(CT_PAIR_DIR)/sim \
    -o msl_ct_pair_tb -f rtl/common.f dv/common/msl_ossl_pkg.sv dv/common/msl_ossl_dpi.c \
    $(CT_PAIR_RTL) dv/unit/ct_pair/msl_ct_pair_tb.sv && \
  $(CT_PAIR_DIR)/sim/msl_ct_pair_tb +seed=$(CT_PAIR_SEED) +pairs=$(1) +verilator+rand+reset+2 \
    +verilator+seed+$(CT_PAIR_SEED) | tee $(CT_PAIR_DIR)/$(1).log'
endef

# Three pairs that hold every key and entropy edge between them
test-ct-pair:
	$(call ct_pair_run,short)

# Six pairs, one edge at a time, outside make test
test-ct-pair-full:
	$(call ct_pair_run,full)
