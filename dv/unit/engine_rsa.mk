# RSA public and CRT sign programs at the engine ports
ENGINE_RSA_DIR := $(BUILD)/engine_rsa
ENGINE_RSA_SEED ?= 1
ENGINE_RSA_LONG_KEYS := 64
ENGINE_RSA_SOURCES := dv/unit/engine_sign/msl_engine_sign_if.sv \
                      dv/unit/engine_sign/msl_engine_sign_pkg.sv dv/unit/engine_rsa/msl_engine_rsa_tb.sv

TESTS += test-engine-rsa

.PHONY: test-engine-rsa test-engine-rsa-4096 test-engine-rsa-long engine-rsa-sim

engine-rsa-sim:
	@mkdir -p $(ENGINE_RSA_DIR)
	$(VERILATOR) $(ENGINE_SIGN_VFLAGS) --top-module msl_engine_rsa_tb --Mdir $(ENGINE_RSA_DIR)/sim \
	  -o msl_engine_rsa_tb -f rtl/common.f $(OSSL_DPI_SOURCES) $(ENGINE_SIGN_RTL) $(ENGINE_RSA_SOURCES)

# A few keys per size and the edge values at 2,048 and 3,072 bits, RSA-4096 key loads and public
# jobs; signatures checked again by Python cryptography
test-engine-rsa:
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && \
	  $(MAKE) --no-print-directory engine-rsa-sim && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) --keys 1 \
	    --out $(ENGINE_RSA_DIR)/cases.txt && \
	  $(ENGINE_RSA_DIR)/sim/msl_engine_rsa_tb +cases=$(ENGINE_RSA_DIR)/cases.txt \
	    +signatures=$(ENGINE_RSA_DIR)/signatures.txt | tee $(ENGINE_RSA_DIR)/sim.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/signatures.txt \
	    --min-count 8'

# One RSA-4096 CRT sign (about 1.6 million cycles), outside make test
test-engine-rsa-4096:
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && \
	  $(MAKE) --no-print-directory engine-rsa-sim && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) --sizes "" --light-sizes 4096 \
	    --light-sign --out $(ENGINE_RSA_DIR)/cases_4096.txt && \
	  $(ENGINE_RSA_DIR)/sim/msl_engine_rsa_tb +cases=$(ENGINE_RSA_DIR)/cases_4096.txt \
	    +signatures=$(ENGINE_RSA_DIR)/signatures_4096.txt | tee $(ENGINE_RSA_DIR)/sim_4096.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/signatures_4096.txt \
	    --min-count 1'

# 64 random keys at every size in the ROM, outside make test
test-engine-rsa-long:
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && \
	  $(MAKE) --no-print-directory engine-rsa-sim && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) \
	    --keys $(ENGINE_RSA_LONG_KEYS) --sizes 2048,3072,4096 --light-sizes "" --out $(ENGINE_RSA_DIR)/long_cases.txt && \
	  $(ENGINE_RSA_DIR)/sim/msl_engine_rsa_tb +cases=$(ENGINE_RSA_DIR)/long_cases.txt \
	    +signatures=$(ENGINE_RSA_DIR)/long_signatures.txt | tee $(ENGINE_RSA_DIR)/long.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/long_signatures.txt \
	    --min-count $(ENGINE_RSA_LONG_KEYS)'
