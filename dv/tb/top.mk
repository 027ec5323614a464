TOP_TB_DIR := $(BUILD)/top
TOP_TB_SEED ?= 1
# Longest first, so the parallel runs end together.
TOP_TB_TESTS ?= ctime sign random keyslot decode backpressure rings flr reset regs cpl_error \
                disable_rebind first_access desc_error

# The constant-time run in CI takes the eight edge keys and two random ones.
# TOP_TB_TESTS=ctime TOP_TB_PLUSARGS=+CT_KEYS=64 runs the full set of random keys.
TOP_TB_PLUSARGS ?= +CT_KEYS=2

TESTS += test-top

.PHONY: test-top

test-top:
	@mkdir -p $(TOP_TB_DIR)
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) TOP_TB_PLUSARGS="$(TOP_TB_PLUSARGS)" scripts/run_test.sh $@ \
	  dv/tb/run_top.sh $(TOP_TB_DIR) $(TOP_TB_SEED) $(TOP_TB_TESTS)

# Long runs outside CI: function reset and tamper at every stage of a job,
# and sign throughput on four engines against a one-engine build.
TOP_LONG_TESTS ?= flr_stages tamper_stages scaling
TOP_LONG_TIMEOUT ?= 5400

.PHONY: test-top-long

test-top-long:
	@mkdir -p $(TOP_TB_DIR)
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) TOP_TB_PLUSARGS="" TOP_TB_TIMEOUT=$(TOP_LONG_TIMEOUT) \
	  scripts/run_test.sh $@ \
	  dv/tb/run_long.sh $(TOP_TB_DIR) $(BUILD)/top_one_engine $(TOP_TB_SEED) $(TOP_LONG_TESTS)
