# Memory master and entropy buffer unit tests
DMA_BUILD := $(BUILD)/dma
ENTROPY_SEED ?= 1
DMA_CASES := read_fields write_fields raw_mixed errors void flr flr_all flr_cpl flr_set flr_set_pf reset_mid reset_held outstanding cpl_errors
ENTROPY_SOURCES := -f rtl/common.f -f rtl/lib/lib_chk.f -f rtl/host/dma.f -f rtl/host/dma_chk.f \
                   dv/unit/dma/tb_entropy.sv

TESTS += test-dma test-entropy

.PHONY: test-dma test-entropy

test-dma:
	@mkdir -p $(DMA_BUILD)/tb
	@JOBS=$(JOBS) DMA_COVERAGE="$(COVERAGE_VFLAGS)" DMA_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) \
	  scripts/run_test.sh test-dma dv/unit/dma/run_dma.sh $(DMA_BUILD)/tb $(DMA_CASES)

test-entropy:
	@mkdir -p $(DMA_BUILD)/entropy
	@scripts/run_test.sh test-entropy bash -c "verilator --binary --timing --assert -O2 --output-groups 0 \
	  -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1' \
	  -Mdir $(DMA_BUILD)/entropy -o Vtb_entropy \
	  --top-module tb_entropy -Irtl/pkg $(COVERAGE_VFLAGS) $(ENTROPY_SOURCES) && \
	  $(DMA_BUILD)/entropy/Vtb_entropy +verilator+rand+reset+2 +verilator+seed+$(ENTROPY_SEED) $(call coverage_file,$@)"

# Synthesis and setup timing of msl_dma alone (not part of test)
DMA_SYN_BUILD := $(DMA_BUILD)/syn
DMA_SYN_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
DMA_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
DMA_LIB_DIR := $(DMA_PLATFORM_DIR)/lib/NLDM

.PHONY: synth-dma
synth-dma:
	@mkdir -p $(DMA_SYN_BUILD)/lib
	@for lib in $(DMA_SYN_LIBS); do gunzip -c $(DMA_LIB_DIR)/asap7sc7p5t_$$lib.lib.gz > $(DMA_SYN_BUILD)/lib/$$lib.lib; done
	@cp $(DMA_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(DMA_SYN_BUILD)/lib/SEQ_RVT_SS_nldm_220123.lib
	DMA_SYN_BUILD=$(DMA_SYN_BUILD) $(YOSYS) -q -l $(DMA_SYN_BUILD)/yosys.log -c dv/unit/dma/syn/synth.tcl
	DMA_SYN_BUILD=$(DMA_SYN_BUILD) DMA_PLATFORM_DIR=$(DMA_PLATFORM_DIR) openroad -no_init -exit \
	  dv/unit/dma/syn/sta.tcl | grep -v STA-1212 | tee $(DMA_SYN_BUILD)/timing.txt
