# RSA public and CRT sign programs at the engine ports
ENGINE_RSA_DIR := $(BUILD)/engine_rsa
ENGINE_RSA_SEED ?= 1
ENGINE_RSA_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(ENGINE_RSA_SEED)
ENGINE_RSA_LONG_KEYS := 64
ENGINE_RSA_EDGE_SIZES := 2048,3072
TESTS += test-engine-rsa

.PHONY: test-engine-rsa test-engine-rsa-edges test-engine-rsa-4096 test-engine-rsa-long engine-rsa-sim

engine-rsa-sim: engine-bench

# One run of the bench: case options, file prefix and the least number of signatures
define engine_rsa_run
@mkdir -p $(ENGINE_RSA_DIR)
@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) $(1) \
    --out $(ENGINE_RSA_DIR)/$(2)_cases.txt && \
  $(ENGINE_TB) +bench=rsa $(ENGINE_RSA_PLUSARGS) +cases=$(ENGINE_RSA_DIR)/$(2)_cases.txt \
    +signatures=$(ENGINE_RSA_DIR)/$(2)_signatures.txt | tee $(ENGINE_RSA_DIR)/$(2).log && \
  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/$(2)_signatures.txt \
    --min-count $(3)'
endef

# One key per size, the edge values and refused keys at 2,048 bits, and at 3,072 bits a
# second public job and the refused keys. The blinding edges share their sign jobs with the
# message edges, and the short modulus signs from a loaded key only. Signatures checked again
# by Python cryptography. RSA-4096 runs in test-engine-rsa-4096.
test-engine-rsa: engine-bench
	$(call engine_rsa_run,--keys 1 --edge-sizes 2048 --merged-edges --light-sizes "",sim,3)

# Every edge value in a job of its own at 2,048 and 3,072 bits, outside make test
test-engine-rsa-edges: engine-bench
	$(call engine_rsa_run,--keys 1 --edge-sizes $(ENGINE_RSA_EDGE_SIZES),edges,10)

# One RSA-4096 CRT sign (about 1.6 million cycles), the key loads with the refused keys and
# three public jobs, outside make test
test-engine-rsa-4096: engine-bench
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) --sizes "" --light-sizes 4096 \
	    --light-sign --out $(ENGINE_RSA_DIR)/cases_4096.txt && \
	  $(ENGINE_TB) +bench=rsa $(ENGINE_RSA_PLUSARGS) +cases=$(ENGINE_RSA_DIR)/cases_4096.txt \
	    +signatures=$(ENGINE_RSA_DIR)/signatures_4096.txt | tee $(ENGINE_RSA_DIR)/sim_4096.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/signatures_4096.txt \
	    --min-count 1'

# 64 random keys at every size in the ROM, outside make test
test-engine-rsa-long: engine-bench
	@mkdir -p $(ENGINE_RSA_DIR)
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && $(ENGINE_TB_CHECK) && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --seed $(ENGINE_RSA_SEED) \
	    --keys $(ENGINE_RSA_LONG_KEYS) --sizes 2048,3072,4096 --light-sizes "" --out $(ENGINE_RSA_DIR)/long_cases.txt && \
	  $(ENGINE_TB) +bench=rsa $(ENGINE_RSA_PLUSARGS) +cases=$(ENGINE_RSA_DIR)/long_cases.txt \
	    +signatures=$(ENGINE_RSA_DIR)/long_signatures.txt | tee $(ENGINE_RSA_DIR)/long.log && \
	  python3 dv/unit/engine_rsa/gen_rsa_cases.py --check $(ENGINE_RSA_DIR)/long_signatures.txt \
	    --min-count $(ENGINE_RSA_LONG_KEYS)'
