# NIST-curve verify, key generation, ECDH and KEY_LOAD programs at the engine ports against OpenSSL
ENGINE_EC_DIR := $(BUILD)/engine_ec
ENGINE_EC_SEED ?= 1
# P-521 runs in its own target: its edge set and random jobs simulate about 32 million cycles
ENGINE_EC_SIZES ?= p256,p384
# Every edge value at P-256. P-384 takes the short set, the off-curve refusals and the zero-s sign.
ENGINE_EC_EDGE_SIZES ?= p256
ENGINE_EC_SWEEP_SIZES ?= p256,p384,p521
ENGINE_EC_SOURCES := dv/unit/engine_ec/msl_engine_ec_if.sv dv/unit/engine_ec/msl_engine_ec_pkg.sv \
                     dv/unit/engine_ec/msl_engine_ec_tb.sv

TESTS += test-engine-ec

.PHONY: test-engine-ec test-engine-ec-p384 test-engine-ec-p521 test-engine-ec-sweep

# One run of the bench: random keys per program, sizes, log name, verdict name and the sizes
# that take every edge value
define engine_ec_run
@mkdir -p $(ENGINE_EC_DIR)
@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
  $(ENGINE_TB) +bench=ec +seed=$(ENGINE_EC_SEED) +random_jobs=$(1) +sizes=$(2) +edge_sizes=$(5) \
    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_EC_SEED) +verilator+error+limit+1000 \
    | tee $(ENGINE_EC_DIR)/$(3).log && \
  failures=$$(grep -c "Assertion failed" $(ENGINE_EC_DIR)/$(3).log); \
  if [ "$$failures" -eq 0 ]; then echo "TEST $(4) PASS"; \
  else echo "TEST $(4) FAIL $$failures assertion failures"; fi'
endef

# Edge cases and one random key per program and size; every job of a program must take
# the program's fixed length
test-engine-ec: engine-bench
	$(call engine_ec_run,1,$(ENGINE_EC_SIZES),sim,ec_assertions,$(ENGINE_EC_EDGE_SIZES))

# Every edge value and one random key at P-384, and at P-521, outside make test
test-engine-ec-p384: engine-bench
	$(call engine_ec_run,1,p384,p384,ec_p384_assertions,p384)

test-engine-ec-p521: engine-bench
	$(call engine_ec_run,1,p521,p521,ec_p521_assertions,p521)

# 64 random keys per program and size, run by hand and not part of make test. At all three
# sizes it simulates about 180 million cycles; ENGINE_EC_SWEEP_SIZES=p256 keeps to one size.
test-engine-ec-sweep: engine-bench
	$(call engine_ec_run,64,$(ENGINE_EC_SWEEP_SIZES),sweep,ec_sweep_assertions,$(ENGINE_EC_SWEEP_SIZES))
