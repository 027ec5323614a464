# Line, branch and cover-point coverage, taken from the builds of the unit and root-of-trust tests
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD)/cov
ifeq ($(COVERAGE),1)
COVERAGE_VFLAGS := --coverage-line --coverage-user dv/cov/exclusions.vlt
$(shell mkdir -p $(COVERAGE_DIR))
else
COVERAGE_VFLAGS :=
endif

# Coverage file of one run, by name
coverage_file = $(if $(COVERAGE_VFLAGS),+verilator+coverage+file+$(abspath $(COVERAGE_DIR))/$(1).dat)

# The tests that write coverage, and every run among them that must leave a file
COVERAGE_TESTS := test-regs test-qm test-dma test-entropy test-dispatch test-dispatch-one-engine test-keystore \
                  test-addsub test-addsub-w16 test-opram test-scalar test-scalar-w16 test-mmul test-mmul-w16 \
                  test-mmul-bound test-seq test-rot
COVERAGE_RUNS = $(filter-out test-dma,$(COVERAGE_TESTS)) $(addprefix test-dma-,$(DMA_CASES)) \
                test-addsub-noise test-addsub-w16-noise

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
	@BUILD=$(BUILD) scripts/run_test.sh coverage bash -c 'cd $(COVERAGE_DIR) && \
	  found=(); for run in $(COVERAGE_RUNS); do \
	    if [ -s $$run.dat ]; then found+=($$run.dat); else echo "TEST coverage_$$run FAIL no coverage file"; fi; \
	  done; \
	  [ $${#found[@]} -gt 0 ] || { echo "TEST coverage FAIL no coverage file at all"; exit 1; }; \
	  verilator_coverage --write merged.dat "$${found[@]}" && rm -rf annotate && \
	  verilator_coverage --annotate annotate --annotate-min 1 merged.dat >annotate.log 2>&1 && \
	  cd $(CURDIR) && python3 scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat --units $(COVERAGE_UNITS) \
	    --build dpu rtl/msl_pke.f --build rot rtl/msl_pke_rot.f --threshold $(COVERAGE_THRESHOLD) \
	    --table $(COVERAGE_DIR)/units.md --missed $(COVERAGE_DIR)/missed.txt'
