TOP_TB_DIR := $(BUILD)/top
TOP_TB_SEED ?= 1
# Longest first, so the parallel runs end together.
TOP_TB_TESTS ?= ctime sign random keyslot rsa_sign ec_verify rsa_fault rsa_pq key_access x25519 keygen \
                ecdh rsa_public decode backpressure rings flr reset regs cpl_error disable_rebind \
                first_access desc_error

# The constant-time run in CI takes the eight edge keys and two random ones.
# TOP_TB_TESTS=ctime TOP_TB_PLUSARGS=+CT_KEYS=64 runs the full set of random keys.
TOP_TB_PLUSARGS ?= +CT_KEYS=2

TESTS += test-top

.PHONY: top-bench test-top

# One build of the testbench serves test-top and test-pke-smoke. A failed build
# leaves no binary, and each of them reports it.
top-bench:
	@mkdir -p $(TOP_TB_DIR)
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) TOP_TB_RUN=0 TOP_TB_HEADER=0 \
	  dv/tb/run_top.sh $(TOP_TB_DIR) $(TOP_TB_SEED) > $(TOP_TB_DIR)/bench.log 2>&1 || true

test-top: top-bench
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) TOP_TB_BUILD=0 TOP_TB_PLUSARGS="$(TOP_TB_PLUSARGS)" \
	  scripts/run_test.sh $@ dv/tb/run_top.sh $(TOP_TB_DIR) $(TOP_TB_SEED) $(TOP_TB_TESTS)

# Long runs outside CI: function reset and tamper at every stage of a job,
# sign throughput on four engines against a one-engine build, CRT signs with
# moduli one bit short at 3,072 and 4,096 bits, sign at P-384 and P-521, and
# verify, ECDH and keygen at every curve.
TOP_LONG_TESTS ?= flr_stages tamper_stages scaling rsa_short sign_curves curves
TOP_LONG_TIMEOUT ?= 5400

.PHONY: test-top-long

test-top-long:
	@mkdir -p $(TOP_TB_DIR)
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) TOP_TB_PLUSARGS="" TOP_TB_TIMEOUT=$(TOP_LONG_TIMEOUT) \
	  scripts/run_test.sh $@ \
	  dv/tb/run_long.sh $(TOP_TB_DIR) $(BUILD)/top_one_engine $(TOP_TB_SEED) $(TOP_LONG_TESTS)
