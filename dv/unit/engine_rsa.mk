# RSA public and CRT sign programs at the engine ports
ENGINE_RSA_DIR := $(BUILD)/engine_rsa
ENGINE_RSA_SEED ?= 1
ENGINE_RSA_LONG_KEYS := 64
TESTS += test-engine-rsa

.PHONY: test-engine-rsa test-engine-rsa-4096 test-engine-rsa-long engine-rsa-sim

engine-rsa-sim: engine-bench

# A few keys per size and the edge values at 2,048 and 3,072 bits, RSA-4096 key loads and public
# jobs; signatures checked again by Python cryptography
test-engine-rsa: engine-bench
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) --keys 1 \
	    --out $(ENGINE_RSA_DIR)/cases.txt && \
	  $(ENGINE_TB) +bench=rsa +cases=$(ENGINE_RSA_DIR)/cases.txt \
	    +signatures=$(ENGINE_RSA_DIR)/signatures.txt | tee $(ENGINE_RSA_DIR)/sim.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/signatures.txt \
	    --min-count 8'

# One RSA-4096 CRT sign (about 1.6 million cycles), outside make test
test-engine-rsa-4096: engine-bench
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) --sizes "" --light-sizes 4096 \
	    --light-sign --out $(ENGINE_RSA_DIR)/cases_4096.txt && \
	  $(ENGINE_TB) +bench=rsa +cases=$(ENGINE_RSA_DIR)/cases_4096.txt \
	    +signatures=$(ENGINE_RSA_DIR)/signatures_4096.txt | tee $(ENGINE_RSA_DIR)/sim_4096.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/signatures_4096.txt \
	    --min-count 1'

# 64 random keys at every size in the ROM, outside make test
test-engine-rsa-long: engine-bench
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) \
	    --keys $(ENGINE_RSA_LONG_KEYS) --sizes 2048,3072,4096 --light-sizes "" --out $(ENGINE_RSA_DIR)/long_cases.txt && \
	  $(ENGINE_TB) +bench=rsa +cases=$(ENGINE_RSA_DIR)/long_cases.txt \
	    +signatures=$(ENGINE_RSA_DIR)/long_signatures.txt | tee $(ENGINE_RSA_DIR)/long.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/long_signatures.txt \
	    --min-count $(ENGINE_RSA_LONG_KEYS)'
