# Synthesis of msl_pke with the RAM wrappers on ASAP7 macros, and setup timing of the unplaced netlist
# (not part of test). synth covers both builds, synth-host stands a stub in for the engines and
# synth-engine takes one engine.
FLOW_HOME ?= /opt/orfs/flow
SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
SYN_MACROS := fakeregfile_128x64 fakeram7_256x256
# Large runs take most of a core for an hour and several GB
SYN_NICE ?= nice -n 10

SYN_SOURCES_pke := -f rtl/msl_pke.f
SYN_SOURCES_rot := -f rtl/msl_pke_rot.f
SYN_SOURCES_host := -f rtl/common.f -f rtl/host/regs_qm.f -f rtl/host/dma.f -f rtl/host/dispatch.f \
                    -f rtl/top/top.f syn/pke/msl_engine_stub.sv
SYN_SOURCES_engine := -f rtl/common.f -f rtl/engine/mmul.f -f rtl/engine/datapath.f -f rtl/engine/engine.f
# The whole builds give cells, flops and macros only: static timing of an unplaced netlist of
# millions of cells takes over 11 GB and names only unbuffered nets
SYN_CELLS_ONLY := pke rot
SYN_TOP_pke := msl_pke
SYN_TOP_rot := msl_pke_rot
SYN_TOP_host := msl_pke
SYN_TOP_engine := msl_engine

.PHONY: synth synth-pke synth-rot synth-host synth-engine
synth: synth-pke synth-rot

synth-pke synth-rot synth-host synth-engine: synth-%:
	@mkdir -p $(BUILD)/synth/$*/lib
	@for lib in $(SYN_CELL_LIBS); do gunzip -c $(SYN_LIB_DIR)/asap7sc7p5t_$$lib.lib.gz > $(BUILD)/synth/$*/lib/$$lib.lib; done
	@cp $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(BUILD)/synth/$*/lib/SEQ_RVT_SS_nldm_220123.lib
	@for macro in $(SYN_MACROS); do cp $(SYN_LIB_DIR)/$$macro.lib $(BUILD)/synth/$*/lib/; done
	@rm -f $(BUILD)/synth/$*/netlist.v $(BUILD)/synth/$*/stat.json $(BUILD)/synth/$*/timing.txt $(BUILD)/synth/$*/report.md
	SYN_BUILD=$(BUILD)/synth/$* SYN_TOP=$(SYN_TOP_$*) SYN_SOURCES="$(SYN_SOURCES_$*)" SYN_MACROS="$(SYN_MACROS)" \
	  /usr/bin/time -o $(BUILD)/synth/$*/yosys.time -f "%e s %M kB" \
	  $(SYN_NICE) $(YOSYS) -q -l $(BUILD)/synth/$*/yosys.log -c syn/pke/synth.tcl
	$(if $(filter $*,$(SYN_CELLS_ONLY)),,SYN_BUILD=$(BUILD)/synth/$* SYN_TOP=$(SYN_TOP_$*) \
	  $(SYN_NICE) sta -no_init -exit syn/pke/sta.tcl > $(BUILD)/synth/$*/timing.txt 2>&1)
	python3 scripts/synth_report.py $(BUILD)/synth/$* $(SYN_TOP_$*) --macros $(SYN_MACROS) \
	  $(if $(filter $*,$(SYN_CELLS_ONLY)),--cells-only)
