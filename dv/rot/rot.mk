# Root-of-trust build: lint, elaboration and the top-level test of msl_pke_rot
ROT_F := rtl/msl_pke_rot.f
ROT_CHK_F := rtl/msl_pke_rot_chk.f
ROT_TB_DIR := $(BUILD)/rot
# The run takes about 40 CPU-s against a build of 170 at -O1, so per-cycle code is compiled at -O1.
# Functions split at 3,000 statements cut the build by about 30 CPU-s with the run unchanged.
# A failed assertion does not stop the run, so every section still prints its verdict.
ROT_VFLAGS := --binary --timing --assert -O2 --output-split-cfuncs 3000 -LDFLAGS -lcrypto -j $(JOBS) \
              -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
              --x-assign unique --x-initial unique -Wno-fatal -Irtl/pkg -Idv/common -Idv/tb $(COVERAGE_VFLAGS)
ROT_TB_SOURCES := dv/common/msl_ossl_pkg.sv dv/common/msl_ossl_dpi.c dv/common/msl_ossl_point.c \
                  dv/rot/msl_rot_tb_pkg.sv \
                  dv/rot/msl_rot_tb_top.sv

ROT_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+1000
# Bench build into an object directory, with its log
rot_build = $(VERILATOR) $(ROT_VFLAGS) --top-module msl_rot_tb_top --Mdir $(1) -o msl_rot_tb_top \
            -f $(ROT_F) -f $(ROT_CHK_F) $(ROT_TB_SOURCES) >$(2) 2>&1

TESTS += test-rot

.PHONY: lint-rot elab-rot test-rot test-rot-p521

lint-rot:
	$(VERILATOR) --lint-only -Wall --top-module msl_pke_rot rtl/lint/verilator.vlt -f $(ROT_F) -f $(ROT_CHK_F)
	$(SLANG) --top msl_pke_rot -f $(ROT_F) -f $(ROT_CHK_F)

test-rot:
	@mkdir -p $(ROT_TB_DIR)
	@rm -f $(ROT_TB_DIR)/rot_signatures.txt
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && \
	  { gcc -std=c11 -Wall -Werror -Isw -o $(ROT_TB_DIR)/regs_header_check dv/rot/rot_regs_header_check.c && \
	    $(ROT_TB_DIR)/regs_header_check || echo "TEST rot_regs_header FAIL check does not build or run"; } && \
	  $(call rot_build,$(ROT_TB_DIR)/obj,$(ROT_TB_DIR)/build.log) || \
	    { tail -20 $(ROT_TB_DIR)/build.log; echo "TEST rot_build FAIL Verilator build"; exit 0; }; \
	  $(ROT_TB_DIR)/obj/msl_rot_tb_top $(ROT_RUN_FLAGS) \
	    +signatures=$(ROT_TB_DIR)/rot_signatures.txt $(call coverage_file,$@) | tee $(ROT_TB_DIR)/sim.log; \
	  grep -q "^TEST rot_all " $(ROT_TB_DIR)/sim.log || echo "TEST rot_all FAIL the run ended before its last section"; \
	  failures=$$(grep -c "Assertion failed" $(ROT_TB_DIR)/sim.log); \
	  if [ "$$failures" -eq 0 ]; then echo "TEST rot_assertions PASS"; \
	  else echo "TEST rot_assertions FAIL $$failures assertion failures"; fi; \
	  python3 dv/scripts/check_signatures.py --name rot_python_verify --min-count 8 $(ROT_TB_DIR)/rot_signatures.txt'

# P-521 key generation with its result at the window start, about 530,000 cycles, so it runs in
# make regress. Its own build directory lets it run beside test-rot.
test-rot-p521:
	@mkdir -p $(ROT_TB_DIR)/p521
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c 'set -o pipefail && \
	  $(call rot_build,$(ROT_TB_DIR)/p521/obj,$(ROT_TB_DIR)/build_p521.log) || \
	    { tail -20 $(ROT_TB_DIR)/build_p521.log; echo "TEST rot_p521_build FAIL Verilator build"; exit 0; }; \
	  $(ROT_TB_DIR)/p521/obj/msl_rot_tb_top $(ROT_RUN_FLAGS) +p521_window_start $(call coverage_file,$@) | \
	    tee $(ROT_TB_DIR)/sim_p521.log; \
	  grep -q "^TEST rot_p521_all " $(ROT_TB_DIR)/sim_p521.log || \
	    echo "TEST rot_p521_all FAIL the run ended before its last section"; \
	  failures=$$(grep -c "Assertion failed" $(ROT_TB_DIR)/sim_p521.log); \
	  if [ "$$failures" -eq 0 ]; then echo "TEST rot_p521_assertions PASS"; \
	  else echo "TEST rot_p521_assertions FAIL $$failures assertion failures"; fi'

# Elaboration of the RoT top, its engine checked by elab-engine
elab-rot:
	scripts/elab.sh rot $(BUILD)/elab
