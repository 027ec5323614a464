TOP_TB_DIR := $(BUILD)/top
TOP_TB_SEED ?= 1
# Longest first, so the parallel runs end together.
TOP_TB_TESTS ?= rsa_fault ec_verify x25519 rsa_pq rsa_sign sign long_beside \
                keyslot cross_page rsa_public random flr_all_vfs ecdh \
                keygen meet_key_load meet_enable_rise reset_alone flr_meet undefined_pairs flr_stagger \
                decode rings backpressure flr reset cpl_error regs disable_rebind first_access \
                meet_disable_tamper meet_disable_cpl desc_error result_error

# The constant-time runs in CI take the short edge sets and two random keys, for
# P-256 sign and RSA-2048 sign only. The short set of P-256 sign is the keys 1
# and n - 1 and the nonces 1 and n - 1. The other secret operations are timed at
# the engine ports in CI and at the ports in test-top-long, which also runs
# ctime over every edge key and 64 random keys. P-521 sign, at 600,000 cycles a
# job, runs in test-top-long only.
#
# Three tests run shorter in CI and whole in test-top-long. random stops
# adding signs at 8 instead of 16, cross_page stages one job from each of its
# four queues instead of two, and long_beside puts two RSA-4096 jobs in each
# RSA queue instead of three and three signs in each sign queue instead of four.
TOP_TB_PLUSARGS ?= +CT_KEYS=2 +CT_SLOW_KEYS=0 +SIGNS=8 +CROSS_PAGE_ROUNDS=1 +BESIDE_RSA=2 +BESIDE_SIGNS=3

TESTS += test-top

.PHONY: top-bench test-top

# One build of the testbench serves test-top and test-pke-smoke. A failed build
# leaves no binary, and each of them reports it.
top-bench:
	@mkdir -p $(TOP_TB_DIR)
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_RUN=0 TOP_TB_HEADER=0 \
	  scripts/run_test.sh --time top-bench \
	  dv/tb/run_top.sh $(TOP_TB_DIR) $(TOP_TB_SEED) > $(TOP_TB_DIR)/bench.log 2>&1 || true

test-top: top-bench
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_BUILD=0 TOP_TB_PLUSARGS="$(TOP_TB_PLUSARGS)" \
	  scripts/run_test.sh $@ dv/tb/run_top.sh $(TOP_TB_DIR) $(TOP_TB_SEED) $(TOP_TB_TESTS)

# One-engine build of the same testbench, the reference of the scaling ratio
# and the bench of the constant-time tests. It starts after the four-engine
# build, which holds up every other top-level test.
TOP_ONE_DIR := $(BUILD)/top_one_engine

.PHONY: top-one-bench test-top-scaling

top-one-bench: | top-bench
	@mkdir -p $(TOP_ONE_DIR)
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_ENGINES=1 TOP_TB_OPT_FAST=-O1 TOP_TB_RUN=0 \
	  TOP_TB_HEADER=0 scripts/run_test.sh --time top-one-bench \
	  dv/tb/run_top.sh $(TOP_ONE_DIR) $(TOP_TB_SEED) > $(TOP_ONE_DIR)/bench.log 2>&1 || true

# The constant-time tests and fault_ec run one job at a time, so they run on
# the one-engine build, where they take the same cycles and figures as on four
# engines at less than half the CPU time. key_access runs there too. Its two
# long jobs, an RSA-2048 sign and a P-256 keygen, then run one after the other
# in 251,000 cycles, which took 57 CPU-seconds against 90 for 207,000 cycles
# on four engines. The tests of rules at the ports need no second engine and
# run there as well, and result_error also runs on four engines, where its
# three jobs run side by side.
TOP_ONE_TESTS ?= ct_rsa_sign ctime key_access fault_ec result_error rsa_public_modulus flr_sets_behind \
                 tamper_sweep reset_valid_held cfg_ignored_idle meet_cpl_kept_flr meet_flr_cpl \
                 meet_zeroize_slot_job meet_flr_fetch_decode meet_flr_key_load meet_doorbell_fetch \
                 meet_tamper_desc_error meet_cfg_busy meet_pf_flr_disable reset_doorbell_early \
                 cpl_error_status tamper_decode

TESTS += test-top-one-engine

.PHONY: test-top-one-engine

test-top-one-engine: top-one-bench
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_BUILD=0 TOP_TB_HEADER=0 TOP_TB_PLUSARGS="$(TOP_TB_PLUSARGS)" \
	  scripts/run_test.sh $@ dv/tb/run_top.sh $(TOP_ONE_DIR) $(TOP_TB_SEED) $(TOP_ONE_TESTS)

# Scaling in CI takes 12 signs on four engines and 8 on one, and no long jobs
# beside them. The ratio is taken over completions 3 to 7 on both builds, and
# the four-engine run needs a round of signs after the window to keep every
# engine busy to its end.
TOP_SCALING_PLUSARGS ?= +SCALING_SIGNS=12
TOP_SCALING_ONE_PLUSARGS ?= +SCALING_SIGNS=8

TESTS += test-top-scaling

test-top-scaling: top-bench top-one-bench
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_BUILD=0 TOP_TB_HEADER=0 TOP_SCALING_MIXED=0 \
	  TOP_TB_PLUSARGS="$(TOP_SCALING_PLUSARGS)" TOP_ONE_PLUSARGS="$(TOP_SCALING_ONE_PLUSARGS)" \
	  scripts/run_test.sh $@ dv/tb/run_long.sh $(TOP_TB_DIR) $(TOP_ONE_DIR) $(TOP_TB_SEED) scaling

# Long runs outside CI: function reset and tamper at every stage of a job,
# the longest reset set with every memory burst at its bound,
# sign throughput on four engines against a one-engine build and beside
# RSA_PUBLIC 4096 jobs and RSA-2048 and RSA-4096 CRT signs, CRT signs with
# moduli one bit short at 3,072 and 4,096 bits, sign at P-384 and P-521,
# verify, ECDH and keygen at every curve, every X25519 case, the whole random,
# cross_page and long_beside tests, a slot zeroize swept one cycle at a time
# over a sign on the slot (every third cycle in CI), and the constant-time
# sweeps of every secret operation over 64 random keys and all edge values.
# Each P-521 sweep simulates about 40 million cycles, close to four CPU-hours
# at the testbench's speed of about 3,000 cycles per second, hence the time
# limit.
TOP_LONG_TESTS ?= ct_ecdh_p521 ct_sign_p521 ct_keygen_p521 flr_stages tamper_stages scaling \
                  ct_ecdh_p384 ct_sign_p384 ct_keygen_p384 ct_rsa_sign ctime rsa_short sign_curves curves \
                  ct_x25519 ct_ecdh ct_keygen ct_rsa_public_4096 ct_rsa_public_3072 ct_rsa_public \
                  fault_x25519 fault_rsa x25519_all long_beside random cross_page longest_set \
                  meet_zeroize_slot_job
TOP_LONG_PLUSARGS ?= +CT_KEYS=64 +CT_EDGES +ZEROIZE_STEP=1
TOP_LONG_TIMEOUT ?= 21600

.PHONY: test-top-long

test-top-long: top-bench top-one-bench
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) JOBS=$(JOBS) $(COVERAGE_TOP_ENV) TOP_TB_BUILD=0 TOP_TB_PLUSARGS="$(TOP_LONG_PLUSARGS)" \
	  TOP_TB_TIMEOUT=$(TOP_LONG_TIMEOUT) \
	  scripts/run_test.sh $@ \
	  dv/tb/run_long.sh $(TOP_TB_DIR) $(TOP_ONE_DIR) $(TOP_TB_SEED) $(TOP_LONG_TESTS)
