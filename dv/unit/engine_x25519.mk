# X25519: the program on Python integers, and on one engine against OpenSSL
ENGINE_X25519_DIR := $(BUILD)/engine_x25519
ENGINE_X25519_SEED ?= 1
ENGINE_X25519_SOURCES := dv/unit/engine_x25519/msl_engine_x25519_pkg.sv \
                         dv/unit/engine_x25519/msl_engine_x25519_tb.sv

TESTS += test-ucode-model-x25519 test-engine-x25519

.PHONY: test-ucode-model-x25519 test-engine-x25519 test-engine-x25519-sweep

# Every directed case and four random keys against the RFC 7748 function and the
# cryptography package, and a flipped bit in each coordinate of the final ladder pair
test-ucode-model-x25519:
	@mkdir -p $(ENGINE_X25519_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ \
	  python3 dv/unit/engine/x25519_model.py --cases 4 --seed $(ENGINE_X25519_SEED)

# Runs past assertion failures so every group gets its verdict, then counts them
define engine_x25519_run
	@mkdir -p $(ENGINE_X25519_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $(1) bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
	  $(ENGINE_TB) +bench=x25519 +seed=$(ENGINE_X25519_SEED) +random=$(2) \
	    +verilator+rand+reset+2 +verilator+seed+$(ENGINE_X25519_SEED) +verilator+error+limit+1000 \
	    +cases=dv/tests/cases/x25519_edges.txt +run=$(3) | tee $(ENGINE_X25519_DIR)/$(1).sim.log && \
	  failures=$$(grep -c "Assertion failed" $(ENGINE_X25519_DIR)/$(1).sim.log); \
	  if [ "$$failures" -eq 0 ]; then echo "TEST x25519_assertions PASS"; \
	  else echo "TEST x25519_assertions FAIL $$failures assertion failures"; fi'
endef

# The cases marked ci and one random key
test-engine-x25519: engine-bench
	$(call engine_x25519_run,$@,1,ci)

# Every directed case and 64 random keys and u, outside make test for its run time
test-engine-x25519-sweep: engine-bench
	$(call engine_x25519_run,$@,64,sweep)
