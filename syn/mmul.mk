# Synthesis and setup timing of the Montgomery multiplier (not part of test).
# synth-mmul times the datapath and control modules one by one; synth-mmul-full takes the whole unit.
MMUL_SYN_BUILD := $(BUILD)/mmul/syn
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
MMUL_SYN_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
MMUL_SYN_PARTS := msl_mmul_lane msl_mmul_lane_syn msl_mmul_quot msl_mmul_quot_syn msl_mmul_head_syn msl_mmul_low msl_mmul_acc msl_mmul_resolve msl_mmul_rows \
                  msl_mmul_copy msl_mmul_drain msl_mmul_store msl_mmul_prep msl_mmul_slots msl_mmul_issue

.PHONY: synth-mmul synth-mmul-full synth-mmul-libs
synth-mmul-libs:
	@mkdir -p $(MMUL_SYN_BUILD)/lib
	@for lib in $(MMUL_SYN_LIBS); do gunzip -c $(ASAP7_LIB_DIR)/asap7sc7p5t_$$lib.lib.gz > $(MMUL_SYN_BUILD)/lib/$$lib.lib; done
	@cp $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(MMUL_SYN_BUILD)/lib/SEQ_RVT_SS_nldm_220123.lib
	@cp $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib $(MMUL_SYN_BUILD)/lib/MACRO_fakeregfile_128x64.lib

synth-mmul: synth-mmul-libs
	@for top in $(MMUL_SYN_PARTS); do \
	  MMUL_SYN_BUILD=$(MMUL_SYN_BUILD) MMUL_SYN_TOP=$$top $(YOSYS) -q -l $(MMUL_SYN_BUILD)/$$top.yosys.log -c syn/mmul/synth.tcl || exit 1; \
	  MMUL_SYN_BUILD=$(MMUL_SYN_BUILD) MMUL_SYN_TOP=$$top sta -no_init -exit syn/mmul/sta.tcl > $(MMUL_SYN_BUILD)/$$top.timing.txt || exit 1; \
	  echo "$$top: $$(grep -m1 'Chip area\|cells' $(MMUL_SYN_BUILD)/$$top.cells.txt | tr -s ' ') $$(grep -i '^wns' $(MMUL_SYN_BUILD)/$$top.timing.txt)," \
	    "worst slack $$(awk '/slack \(/ { print $$1; exit }' $(MMUL_SYN_BUILD)/$$top.timing.txt)," \
	    "register to register $$(awk '/^register to register/ { found = 1 } found && /slack \(/ { print $$1; exit }' $(MMUL_SYN_BUILD)/$$top.timing.txt)"; \
	done

synth-mmul-full: synth-mmul-libs
	MMUL_SYN_BUILD=$(MMUL_SYN_BUILD) MMUL_SYN_TOP=msl_mmul_syn $(YOSYS) -q -l $(MMUL_SYN_BUILD)/msl_mmul_syn.yosys.log -c syn/mmul/synth.tcl
	MMUL_SYN_BUILD=$(MMUL_SYN_BUILD) MMUL_SYN_TOP=msl_mmul_syn sta -no_init -exit syn/mmul/sta.tcl | tee $(MMUL_SYN_BUILD)/msl_mmul_syn.timing.txt
