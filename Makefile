# Musala-PKE build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
TOP_F := rtl/msl_pke.f
TOP_CHK_F := rtl/msl_pke_chk.f

.PHONY: all ci regress print-tests lint lint-verilator lint-slang lint-format elab elab-dpu elab-engine test mutants synth help
all: lint test elab

help:
	@echo "targets: ci regress lint elab test mutants synth (see README)"

# Unit and top-level test fragments each add their targets to TESTS
TESTS :=
include $(sort $(wildcard dv/*/*.mk dv/*.mk))
include $(sort $(wildcard syn/*.mk))
include $(sort $(wildcard formal/*.mk))

test: $(TESTS)
	@python3 scripts/summary.py $(BUILD) $(TESTS)

# LINT
lint: lint-verilator lint-slang lint-rot lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module msl_pke rtl/lint/verilator.vlt -f $(TOP_F) -f $(TOP_CHK_F)

lint-slang:
	$(SLANG) --top msl_pke -f $(TOP_F) -f $(TOP_CHK_F)

lint-format:
	@status=0; for file in $$(sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $$(find rtl -name '*.f') | sort -u); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# ELABORATION
# Both builds instantiate the engine with the same parameters, so elab-engine covers the engines
# of both, and elab-dpu and elab-rot check the rest of each build with the engine as a black box.
elab: elab-engine elab-dpu elab-rot

elab-engine elab-dpu:
	scripts/elab.sh $(@:elab-%=%) $(BUILD)/elab

# MUTANTS
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants

print-tests:
	@echo $(TESTS)

# REGRESSION
# Full sweeps and long runs, outside CI. Every target keeps its own log and verdicts.
REGRESS_TESTS := test-top-long test-engine-ec-sweep test-engine-ec-p521 test-engine-ec-p384 \
                 test-engine-x25519-sweep test-engine-sign-sweep test-engine-rsa-long test-engine-rsa-4096 \
                 test-engine-rsa-edges test-ucode-model-rsa-full test-ucode-model-p521 test-ct-pair-full \
                 test-rot-p521

regress:
	@$(MAKE) --no-print-directory -k $(REGRESS_TESTS); \
	python3 scripts/summary.py $(BUILD) $(REGRESS_TESTS)

ci:
	scripts/ci.sh

ifneq ($(CI_TOP_JOBS),)
test-top test-pke-smoke: JOBS := $(CI_TOP_JOBS)
endif

# A check whose exit status is its verdict, as one goal of the CI run
ci-check-%:
	@scripts/run_test.sh --exit-status $* $(MAKE) --no-print-directory $* JOBS=$(JOBS)
