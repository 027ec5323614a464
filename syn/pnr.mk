# msl_engine through the OpenROAD flow on ASAP7 to global placement and the flow's repair (not part of test)
PNR_WORK := $(abspath $(BUILD)/pnr)
# PNR_DESIGN and PNR_LISTS take another top through the same flow, for example
# PNR_DESIGN=msl_dma PNR_LISTS="rtl/common.f rtl/host/dma.f"
PNR_DESIGN ?= msl_engine
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(PNR_DESIGN)/base
PNR_FLOW := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/engine/config.mk) \
            WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_DESIGN)

.PHONY: pnr-engine
pnr-engine:
	@mkdir -p $(PNR_WORK)/$(PNR_DESIGN)
	$(SYN_NICE) $(PNR_FLOW) $(PNR_RESULTS)/3_4_place_resized.odb
	$(SYN_NICE) $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/engine/report.tcl) \
	  > $(PNR_WORK)/$(PNR_DESIGN)/timing.txt 2>&1
	python3 scripts/place_report.py $(PNR_WORK)/$(PNR_DESIGN)/timing.txt $(PNR_DESIGN)
