# NIST-curve verify, key generation, ECDH and KEY_LOAD programs at the engine ports against OpenSSL
ENGINE_EC_DIR := $(BUILD)/engine_ec
ENGINE_EC_SEED ?= 1
# P-521 runs in its own target: its edge set alone simulates about 26 million cycles
ENGINE_EC_SIZES ?= p256,p384
ENGINE_EC_SWEEP_SIZES ?= p256,p384,p521
ENGINE_EC_SOURCES := dv/unit/engine_ec/msl_engine_ec_if.sv dv/unit/engine_ec/msl_engine_ec_pkg.sv \
                     dv/unit/engine_ec/msl_engine_ec_tb.sv
ENGINE_EC_BUILD_CMD = $(VERILATOR) $(ENGINE_SIGN_VFLAGS) --top-module msl_engine_ec_tb --Mdir $(ENGINE_EC_DIR)/sim \
	    -o msl_engine_ec_tb -f rtl/common.f $(OSSL_DPI_SOURCES) $(ENGINE_SIGN_RTL) $(ENGINE_EC_SOURCES)

TESTS += test-engine-ec

.PHONY: test-engine-ec test-engine-ec-p521 test-engine-ec-sweep

# Edge cases and one random key per program and size; every job of a program must take
# the program's fixed length
test-engine-ec:
	@mkdir -p $(ENGINE_EC_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_EC_BUILD_CMD) && \
	  $(ENGINE_EC_DIR)/sim/msl_engine_ec_tb +seed=$(ENGINE_EC_SEED) +random_jobs=1 +sizes=$(ENGINE_EC_SIZES) \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_EC_SEED) +verilator+error+limit+1000 \
	    | tee $(ENGINE_EC_DIR)/sim.log && \
	  failures=$$(grep -c "Assertion failed" $(ENGINE_EC_DIR)/sim.log); \
	  if [ "$$failures" -eq 0 ]; then echo "TEST ec_assertions PASS"; \
	  else echo "TEST ec_assertions FAIL $$failures assertion failures"; fi'

# The same edge cases and one random key at P-521, outside make test
test-engine-ec-p521:
	@mkdir -p $(ENGINE_EC_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_EC_BUILD_CMD) && \
	  $(ENGINE_EC_DIR)/sim/msl_engine_ec_tb +seed=$(ENGINE_EC_SEED) +random_jobs=1 +sizes=p521 \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_EC_SEED) +verilator+error+limit+1000 \
	    | tee $(ENGINE_EC_DIR)/p521.log && \
	  failures=$$(grep -c "Assertion failed" $(ENGINE_EC_DIR)/p521.log); \
	  if [ "$$failures" -eq 0 ]; then echo "TEST ec_p521_assertions PASS"; \
	  else echo "TEST ec_p521_assertions FAIL $$failures assertion failures"; fi'

# 64 random keys per program and size, run by hand and not part of make test. At all three
# sizes it simulates about 180 million cycles; ENGINE_EC_SWEEP_SIZES=p256 keeps to one size.
test-engine-ec-sweep:
	@mkdir -p $(ENGINE_EC_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_EC_BUILD_CMD) && \
	  $(ENGINE_EC_DIR)/sim/msl_engine_ec_tb +seed=$(ENGINE_EC_SEED) +random_jobs=64 +sizes=$(ENGINE_EC_SWEEP_SIZES) \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_EC_SEED) +verilator+error+limit+1000 \
	    | tee $(ENGINE_EC_DIR)/sweep.log && \
	  failures=$$(grep -c "Assertion failed" $(ENGINE_EC_DIR)/sweep.log); \
	  if [ "$$failures" -eq 0 ]; then echo "TEST ec_sweep_assertions PASS"; \
	  else echo "TEST ec_sweep_assertions FAIL $$failures assertion failures"; fi'
