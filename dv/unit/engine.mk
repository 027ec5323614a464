# Sequencer bench and the instruction-level model of the microcode
ENGINE_BUILD := $(BUILD)/engine
ENGINE_SEED ?= 1
# Per-cycle code at -O1, the run-once constructors at -O0 to shorten the build. The run is
# about 10 s at -O2 and 19 s at -O1, while -O1 halves the 290 CPU-s compile. Loops are not
# unrolled, which halves the C++ again for a slower run. Output files are not grouped, so that
# a mutant rebuild takes most objects from the compiler cache. Rolled loops in the multiplier's
# adder trees read as latches to Verilator, so that warning is left to the lint targets.
ENGINE_VFLAGS := --binary --timing --assert -O2 -Wno-fatal -Wno-LATCH -j $(JOBS) --output-groups 0 \
                 --unroll-count 1 --x-assign unique --x-initial unique \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" $(COVERAGE_VFLAGS)
# The bench ROM adds the hazard programs and label addresses to the shipped microcode
ENGINE_RTL := $(ENGINE_BUILD)/common.f -f rtl/lib/lib_chk.f -f rtl/engine/mmul.f \
              -f rtl/engine/datapath.f -f rtl/engine/engine.f \
              $(addprefix -f ,$(wildcard rtl/engine/mmul_chk.f rtl/engine/datapath_chk.f)) \
              -f rtl/engine/engine_chk.f

TESTS += test-ucode-model test-ucode-model-nist test-ucode-model-rsa test-seq

.PHONY: test-ucode-model test-ucode-model-nist test-ucode-model-p521 test-ucode-model-rsa test-ucode-model-rsa-full \
        test-seq test-seq-refmul ucode

# Programs of the shipped ROM, in ROM order
UCODE_SOURCES := rtl/ucode/p256_sign.py
UCODE_SOURCES += rtl/ucode/p256_key_load.py
UCODE_SOURCES += rtl/ucode/p256_verify.py
UCODE_SOURCES += rtl/ucode/p256_ecdh.py
UCODE_SOURCES += rtl/ucode/ec_key_load.py
UCODE_SOURCES += rtl/ucode/p384_ec.py
UCODE_SOURCES += rtl/ucode/p521_ec.py
UCODE_SOURCES += rtl/ucode/rsa2048_sign.py
UCODE_SOURCES += rtl/ucode/rsa2048_public.py
UCODE_SOURCES += rtl/ucode/rsa3072_sign.py
UCODE_SOURCES += rtl/ucode/rsa3072_public.py
UCODE_SOURCES += rtl/ucode/rsa4096_public.py
UCODE_SOURCES += rtl/ucode/x25519.py
UCODE_SOURCES += rtl/ucode/x25519_key_load.py
UCODE_SOURCES += rtl/ucode/rsa4096_sign.py
UCODE_SOURCES += rtl/ucode/rsa2048_key_load.py
UCODE_SOURCES += rtl/ucode/rsa3072_key_load.py
UCODE_SOURCES += rtl/ucode/rsa4096_key_load.py

# Regenerate the shipped constant and microcode packages from their sources
ucode:
	python3 scripts/gen_curve_pkg.py --out rtl/pkg/msl_curve_pkg.sv
	python3 scripts/ucode_asm.py $(UCODE_SOURCES) --out rtl/pkg/msl_ucode_pkg.sv
	verible-verilog-format --inplace rtl/pkg/msl_curve_pkg.sv
	verible-verilog-format --inplace rtl/pkg/msl_ucode_pkg.sv

# RSA programs on Python integers, keys from seeded primes, with KEY_LOAD checked against
# the slot constants and followed by a signature from the constants it left. The edge keys
# and values are taken at 2,048 bits, and at every size in test-ucode-model-rsa-full.
test-ucode-model-rsa:
	@mkdir -p $(ENGINE_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ \
	  python3 dv/unit/engine/rsa_model.py --keys 1 --edge-sizes 2048 --seed $(ENGINE_SEED)

test-ucode-model-rsa-full:
	@mkdir -p $(ENGINE_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ \
	  python3 dv/unit/engine/rsa_model.py --keys 1 --seed $(ENGINE_SEED)

# The P-256 programs run on Python integers, against Python's own affine arithmetic
test-ucode-model:
	@mkdir -p $(ENGINE_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ \
	  python3 dv/unit/engine/ucode_model.py --only p256 --cases 8 --seed $(ENGINE_SEED)

# Sign, verify, key generation and ECDH on P-384, one random key each beside the edges.
# P-521 takes the same programs at nine words and runs outside make test.
test-ucode-model-nist:
	@mkdir -p $(ENGINE_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ \
	  python3 dv/unit/engine/ucode_model.py --only p384 --key-cases 1 --seed $(ENGINE_SEED)

test-ucode-model-p521:
	@mkdir -p $(ENGINE_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ \
	  python3 dv/unit/engine/ucode_model.py --only p521 --key-cases 1 --seed $(ENGINE_SEED)

test-seq:
	@mkdir -p $(ENGINE_BUILD)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  python3 dv/unit/engine/gen_seq_cases.py --seed $(ENGINE_SEED) \
	    --pkg $(ENGINE_BUILD)/msl_ucode_pkg.sv --cases $(ENGINE_BUILD)/seq_cases.txt && \
	  sed "s|^-f rtl/pkg/engine_pkgs.f|rtl/pkg/msl_curve_pkg.sv\n$(ENGINE_BUILD)/msl_ucode_pkg.sv|" \
	    rtl/common.f > $(ENGINE_BUILD)/common.f && \
	  $(VERILATOR) $(ENGINE_VFLAGS) --top-module msl_seq_tb --Mdir $(ENGINE_BUILD)/seq -o msl_seq_tb \
	    -f $(ENGINE_RTL) dv/unit/engine/msl_seq_tb.sv && \
	  $(ENGINE_BUILD)/seq/msl_seq_tb +cases=$(ENGINE_BUILD)/seq_cases.txt \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_SEED) $(call coverage_file,$@)'

# The same cases with a behavioral multiplier in place of msl_mmul, which checks the
# sequencer, the microcode and the other units apart from the multiplier. It is run
# by hand when msl_mmul is in question, and is not part of make test.
test-seq-refmul:
	@mkdir -p $(ENGINE_BUILD)/refmul
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  python3 dv/unit/engine/gen_seq_cases.py --seed $(ENGINE_SEED) \
	    --pkg $(ENGINE_BUILD)/refmul/msl_ucode_pkg.sv --cases $(ENGINE_BUILD)/refmul/seq_cases.txt && \
	  sed "s|^-f rtl/pkg/engine_pkgs.f|rtl/pkg/msl_curve_pkg.sv\n$(ENGINE_BUILD)/refmul/msl_ucode_pkg.sv|" \
	    rtl/common.f > $(ENGINE_BUILD)/refmul/common.f && \
	  $(VERILATOR) $(ENGINE_VFLAGS) --top-module msl_seq_tb --Mdir $(ENGINE_BUILD)/refmul/obj \
	    -o msl_seq_tb -f $(ENGINE_BUILD)/refmul/common.f -f rtl/lib/lib_chk.f \
	    -f rtl/engine/datapath.f -f rtl/engine/engine.f \
	    $(addprefix -f ,$(wildcard rtl/engine/datapath_chk.f)) -f rtl/engine/engine_chk.f \
	    dv/unit/engine/msl_mmul_ref.sv dv/unit/engine/msl_seq_tb.sv && \
	  $(ENGINE_BUILD)/refmul/obj/msl_seq_tb +cases=$(ENGINE_BUILD)/refmul/seq_cases.txt'
