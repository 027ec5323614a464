# Synthesis and placed setup timing of the engine units beside the multiplier, one module at a time
# (not part of test). time-engine runs every part, time-engine-<part> one of them.
ENG_SYN_BUILD := $(abspath $(BUILD)/engine/syn)
ENG_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ENG_SYN_PARTS := msl_addsub_syn msl_addsub_arith msl_addsub_slots msl_seq_syn msl_seq_sb \
                 msl_scalar_syn msl_opram

.PHONY: time-engine time-engine-libs
time-engine-libs:
	@mkdir -p $(ENG_SYN_BUILD)/lib
	@for lib in $(SYN_CELL_LIBS); do gunzip -c $(SYN_LIB_DIR)/asap7sc7p5t_$$lib.lib.gz > $(ENG_SYN_BUILD)/lib/$$lib.lib; done
	@cp $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(ENG_SYN_BUILD)/lib/SEQ_RVT_SS_nldm_220123.lib
	@cp $(SYN_LIB_DIR)/fakeregfile_128x64.lib $(ENG_SYN_BUILD)/lib/MACRO_fakeregfile_128x64.lib

time-engine:
	@status=0; for part in $(ENG_SYN_PARTS); do \
	  $(MAKE) --no-print-directory time-engine-$$part || status=1; \
	done; exit $$status

time-engine-%: time-engine-libs
	@rm -f $(ENG_SYN_BUILD)/$*.v $(ENG_SYN_BUILD)/$*.timing.txt
	ENG_SYN_BUILD=$(ENG_SYN_BUILD) ENG_SYN_TOP=$* ENG_ABC_SCRIPT="$(ENG_ABC_SCRIPT)" \
	  $(SYN_NICE) $(YOSYS) -q -l $(ENG_SYN_BUILD)/$*.yosys.log -c syn/engine/synth.tcl
	ENG_SYN_BUILD=$(ENG_SYN_BUILD) ENG_SYN_TOP=$* ENG_PLATFORM_DIR=$(ENG_PLATFORM_DIR) \
	  $(SYN_NICE) openroad -no_init -no_splash -exit syn/engine/sta.tcl > $(ENG_SYN_BUILD)/$*.timing.txt 2>&1
	@grep -q '^SECTION end' $(ENG_SYN_BUILD)/$*.timing.txt || { tail -20 $(ENG_SYN_BUILD)/$*.timing.txt; exit 1; }
	@echo "$*: $$(grep -m1 'Chip area' $(ENG_SYN_BUILD)/$*.cells.txt | tr -s ' ') \
	  $$(grep -m1 '^wns' $(ENG_SYN_BUILD)/$*.timing.txt)"
