# P-256 sign at the engine ports, and the self-check of the OpenSSL reference library
ENGINE_SIGN_DIR := $(BUILD)/engine_sign
ENGINE_SIGN_SEED ?= 1
ENGINE_SIGN_RANDOM_JOBS := 1
ENGINE_SIGN_SWEEP_JOBS := 64
ENGINE_SIGN_ERROR_LIMIT := 1000
ENGINE_SIGN_RTL ?= -f rtl/lib/lib_chk.f $(addprefix -f ,$(sort $(wildcard rtl/engine/*.f)))
# Per-cycle code at -O1 with small functions inlined. It simulates as fast as at -O2 (an
# RSA-2048 sign and public job in 13.3 CPU-s against 13.5) and compiles in about 190 CPU-s
# against 290. The large constructors run once and are compiled at -O0.
ENGINE_SIGN_VFLAGS := --binary --timing --assert -O2 -LDFLAGS -lcrypto -j $(JOBS) \
                      -MAKEFLAGS "OPT_FAST='-O1 -finline-small-functions' OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                      --x-assign unique --x-initial unique --timescale 1ns/10ps -Wno-fatal \
                      -Irtl/pkg -Idv/common -Idv/unit/engine_sign
OSSL_DPI_SOURCES := dv/common/msl_ossl_pkg.sv dv/common/msl_ossl_dpi.c
# The library self-check runs for well under a second, so nothing is optimized
OSSL_DPI_VFLAGS := --binary --timing --assert -LDFLAGS -lcrypto -j $(JOBS) \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                   --x-assign unique --x-initial unique --timescale 1ns/10ps -Wno-fatal \
                   -Irtl/pkg -Idv/common
ENGINE_SIGN_SOURCES := dv/unit/engine_sign/msl_engine_sign_if.sv \
                       dv/unit/engine_sign/msl_engine_sign_pkg.sv dv/unit/engine_sign/msl_engine_sign_tb.sv

# One build of the engine serves the sign, NIST-curve, X25519 and RSA benches, and +bench= picks
# the one that runs. A failed build removes the binary, so no bench runs a stale one.
ENGINE_TB_DIR := $(BUILD)/engine_tb
ENGINE_TB := $(ENGINE_TB_DIR)/sim/msl_engine_tb
ENGINE_TB_SOURCES = $(ENGINE_SIGN_SOURCES) $(ENGINE_EC_SOURCES) $(ENGINE_X25519_SOURCES) \
                    dv/unit/engine_rsa/msl_engine_rsa_tb.sv dv/unit/engine/msl_engine_tb.sv
ENGINE_TB_CHECK = test -x $(ENGINE_TB) || { tail -20 $(ENGINE_TB_DIR)/build.log; \
                  echo "no engine testbench binary, see $(ENGINE_TB_DIR)/build.log"; exit 1; }

TESTS += test-ossl-dpi test-engine-sign

.PHONY: test-ossl-dpi test-engine-sign test-engine-sign-sweep engine-bench

engine-bench:
	@mkdir -p $(ENGINE_TB_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh --time engine-bench \
	  $(VERILATOR) $(ENGINE_SIGN_VFLAGS) -Idv/unit/engine_ec -Idv/unit/engine_x25519 --top-module msl_engine_tb \
	  --Mdir $(ENGINE_TB_DIR)/sim -o msl_engine_tb -f rtl/common.f $(OSSL_DPI_SOURCES) $(ENGINE_SIGN_RTL) \
	  $(ENGINE_TB_SOURCES) >$(ENGINE_TB_DIR)/build.log 2>&1 || rm -f $(ENGINE_TB)

test-ossl-dpi:
	@mkdir -p $(ENGINE_SIGN_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  $(VERILATOR) $(OSSL_DPI_VFLAGS) --top-module msl_ossl_dpi_test --Mdir $(ENGINE_SIGN_DIR)/ossl \
	    -o msl_ossl_dpi_test $(OSSL_DPI_SOURCES) dv/common/msl_ossl_dpi_test.sv && \
	  $(ENGINE_SIGN_DIR)/ossl/msl_ossl_dpi_test +fixtures=dv/tests/fixtures'

# The run goes on past assertion failures so that every group gets its verdict, and
# the failures are counted from the log afterwards. The signature file is checked again
# by Python cryptography. Arguments: random keys, file prefix, verdict name.
define engine_sign_run
@mkdir -p $(ENGINE_SIGN_DIR)
@rm -f $(ENGINE_SIGN_DIR)/$(2)_signatures.txt $(ENGINE_SIGN_DIR)/$(2)_jobs.txt
@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
  $(ENGINE_TB) +bench=sign +seed=$(ENGINE_SIGN_SEED) +random_jobs=$(1) \
    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_SIGN_SEED) +verilator+error+limit+$(ENGINE_SIGN_ERROR_LIMIT) \
    +cases=dv/tests/cases/p256_sign_edges.txt \
    +signatures=$(ENGINE_SIGN_DIR)/$(2)_signatures.txt +jobs=$(ENGINE_SIGN_DIR)/$(2)_jobs.txt \
    | tee $(ENGINE_SIGN_DIR)/$(2).log && \
  failures=$$(grep -c "Assertion failed" $(ENGINE_SIGN_DIR)/$(2).log); \
  if [ "$$failures" -eq 0 ]; then echo "TEST $(3) PASS"; \
  else echo "TEST $(3) FAIL $$failures assertion failures, first: $$(grep -m1 "Assertion failed" $(ENGINE_SIGN_DIR)/$(2).log)"; fi; \
  python3 dv/scripts/check_signatures.py --min-count $(1) $(ENGINE_SIGN_DIR)/$(2)_signatures.txt'
endef

# The edge values, the aborts and one random key
test-engine-sign: engine-bench
	$(call engine_sign_run,$(ENGINE_SIGN_RANDOM_JOBS),p256_sign,p256_sign_assertions)

# The same with 64 random keys, outside make test
test-engine-sign-sweep: engine-bench
	$(call engine_sign_run,$(ENGINE_SIGN_SWEEP_JOBS),p256_sign_sweep,p256_sign_sweep_assertions)
