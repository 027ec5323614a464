# Line, branch and cover-point coverage, taken from the builds of the tests
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD)/cov
ifeq ($(COVERAGE),1)
COVERAGE_VFLAGS := --coverage-line --coverage-user dv/cov/exclusions.vlt
$(shell mkdir -p $(COVERAGE_DIR))
# The top-level builds count cover points only. Their line coverage would slow the longest runs
# of the suite, so lines are counted in the unit and root-of-trust benches.
COVERAGE_TOP_ENV := TOP_TB_COVERAGE=--coverage-user TOP_TB_COVERAGE_DIR=$(abspath $(COVERAGE_DIR))
else
COVERAGE_VFLAGS :=
COVERAGE_TOP_ENV :=
endif

# Coverage file of one run, by name
coverage_file = $(if $(COVERAGE_VFLAGS),+verilator+coverage+file+$(abspath $(COVERAGE_DIR))/$(1).dat)

# The tests that write coverage, and every run among them that must leave a file
COVERAGE_UNIT_TESTS := test-regs test-qm test-dma test-entropy test-dispatch test-dispatch-one-engine \
                       test-keystore test-addsub test-addsub-w16 test-opram test-scalar test-scalar-w16 test-mmul \
                       test-mmul-w16 test-mmul-bound test-seq test-rot
COVERAGE_TOP_TESTS := test-top test-top-one-engine test-top-scaling test-pke-smoke
COVERAGE_TESTS := $(COVERAGE_UNIT_TESTS) $(COVERAGE_TOP_TESTS)
COVERAGE_RUNS = $(filter-out test-dma,$(COVERAGE_UNIT_TESTS)) $(addprefix test-dma-,$(DMA_CASES)) \
                test-addsub-noise test-addsub-w16-noise $(addprefix top_,$(TOP_TB_TESTS) smoke scaling) \
                $(addprefix top_one_engine_,$(TOP_ONE_TESTS) scaling)

# Units held to the threshold. rtl/top holds no statement that line coverage counts.
COVERAGE_UNITS := rtl/host rtl/engine rtl/rot rtl/lib
COVERAGE_THRESHOLD := 90

.PHONY: coverage coverage-report

coverage:
	@rm -f $(COVERAGE_DIR)/*.dat
	@$(MAKE) --no-print-directory -k $(COVERAGE_TESTS); \
	$(MAKE) --no-print-directory coverage-report

# Merge, annotate and judge the files the tests left
coverage-report:
	@BUILD=$(BUILD) scripts/run_test.sh coverage bash -c 'found=(); \
	  for run in $(COVERAGE_RUNS); do \
	    if [ -s $(COVERAGE_DIR)/$$run.dat ]; then found+=($(COVERAGE_DIR)/$$run.dat); \
	    else echo "TEST coverage_$$run FAIL no coverage file"; fi; \
	  done; \
	  [ $${#found[@]} -gt 0 ] || { echo "TEST coverage FAIL no coverage file at all"; exit 1; }; \
	  verilator_coverage --write $(COVERAGE_DIR)/merged.dat "$${found[@]}" && rm -rf $(COVERAGE_DIR)/annotate && \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	    >$(COVERAGE_DIR)/annotate.log 2>&1 && \
	  python3 scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat --units $(COVERAGE_UNITS) \
	    --build dpu rtl/msl_pke.f --build rot rtl/msl_pke_rot.f --threshold $(COVERAGE_THRESHOLD) \
	    --table $(COVERAGE_DIR)/units.md --missed $(COVERAGE_DIR)/missed.txt'
