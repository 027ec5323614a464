# Units through the OpenROAD flow on ASAP7 to routing, one at a time, with a verdict from their reports
# (not part of test). pnr-engine takes msl_engine to global placement only.
PNR_WORK := $(abspath $(BUILD)/pnr)
PNR_CORNERS := WC BC
PNR_ENGINE_LISTS := rtl/common.f rtl/engine/mmul.f rtl/engine/datapath.f rtl/engine/engine.f
PNR_HOST_LISTS := rtl/common.f rtl/host/regs_qm.f rtl/host/dma.f rtl/host/dispatch.f

# Units above about 50,000 cells are left out (see the README for each)
PNR_UNITS ?= msl_opram msl_scalar_syn msl_dma
PNR_LISTS_msl_opram := $(PNR_ENGINE_LISTS)
PNR_LISTS_msl_scalar_syn := $(PNR_ENGINE_LISTS) syn/engine/msl_scalar_syn.sv
PNR_LISTS_msl_seq_syn := $(PNR_ENGINE_LISTS) syn/engine/msl_seq_syn.sv
PNR_LISTS_msl_dma := rtl/common.f rtl/host/dma.f
PNR_LISTS_msl_engine := $(PNR_ENGINE_LISTS)
$(foreach unit,lane quot low prep acc resolve rows copy drain store issue slots,\
  $(eval PNR_LISTS_msl_mmul_$(unit) := $(PNR_ENGINE_LISTS)))
$(foreach unit,lane quot head,$(eval PNR_LISTS_msl_mmul_$(unit)_syn := $(PNR_ENGINE_LISTS) syn/mmul/msl_mmul_$(unit)_syn.sv))
$(foreach unit,arith slots step,$(eval PNR_LISTS_msl_addsub_$(unit) := $(PNR_ENGINE_LISTS)))
PNR_LISTS_msl_addsub_syn := $(PNR_ENGINE_LISTS) syn/engine/msl_addsub_syn.sv
PNR_LISTS_msl_entropy := rtl/common.f rtl/host/msl_entropy.sv
PNR_LISTS_msl_keystore := rtl/common.f rtl/host/msl_keystore.sv
PNR_LISTS_msl_dispatch := rtl/common.f rtl/host/dispatch.f
PNR_LISTS_msl_qm := rtl/common.f rtl/host/regs_qm.f
PNR_LISTS_msl_regs := rtl/common.f rtl/host/regs_qm.f
PNR_LISTS_msl_regs_qblock := rtl/common.f rtl/host/regs_qm.f
PNR_LISTS_msl_regs_fnrst := rtl/common.f rtl/host/regs_qm.f
PNR_ROT_LISTS := rtl/common.f rtl/host/dispatch.f rtl/rot/msl_rot_pkg.sv rtl/rot/msl_rot_word_if.sv \
                 rtl/rot/msl_rot_window.sv rtl/rot/msl_rot_stage_rd.sv rtl/rot/msl_rot_unload_wr.sv \
                 rtl/rot/msl_rot_fuse.sv rtl/rot/msl_rot_job_mux.sv rtl/rot/msl_rot_regs.sv
$(foreach unit,regs window fuse stage_rd unload_wr job_mux,$(eval PNR_LISTS_msl_rot_$(unit) := $(PNR_ROT_LISTS)))
PNR_LISTS_msl_rot_fuse_syn := $(PNR_ROT_LISTS) syn/rot/msl_rot_fuse_syn.sv
PNR_LISTS_msl_rot_regs_syn := $(PNR_LISTS_msl_rot_fuse_syn) syn/rot/msl_rot_regs_syn.sv

# Units have thousands of ports (the queue configuration alone is about 14,500 bits), more than the
# pin slots of a die at two tracks a pin, so pins go on every track. The register block and the
# queue manager also get a larger die.
$(foreach unit,msl_regs msl_qm,$(eval PNR_UTIL_$(unit) := 25))

# The key store's RAM rows are 512 bits wide, so its macros get the platform's halo of 10 um rather
# than the engines' 2 um, to leave routing room for their data pins and the power straps between them.
PNR_HALO_msl_keystore := 10 10
PNR_PINS ?= -min_distance 1 -min_distance_in_tracks

PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/engine/config.mk) \
           WORK_HOME=$(PNR_WORK) DESIGN_NAME=$* PNR_LISTS="$(PNR_LISTS_$*)" CORNERS="$(PNR_CORNERS)" \
           NUM_CORES=$(PNR_CORES) $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) \
           $(if $(PNR_HALO_$*),MACRO_PLACE_HALO="$(PNR_HALO_$*)") \
           PLACE_PINS_ARGS="$(PNR_PINS)"

.PHONY: pnr pnr-engine
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || status=1; \
	done; \
	for unit in $(PNR_UNITS); do cat $(PNR_WORK)/$$unit/row.md 2>/dev/null || echo "TEST pnr_$$unit FAIL no report"; done; \
	exit $$status

pnr-unit-%:
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_WORK)/$*/row.md $(PNR_WORK)/$*/timing.txt
	$(SYN_NICE) $(PNR_FLOW) > $(PNR_WORK)/$*/flow.log 2>&1 || (tail -20 $(PNR_WORK)/$*/flow.log; false)
	$(SYN_NICE) $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/report.tcl) > $(PNR_WORK)/$*/timing.txt 2>&1
	python3 scripts/pnr_report.py $(PNR_WORK) $* "$(PNR_CORNERS)" > $(PNR_WORK)/$*/row.md; \
	  status=$$?; cat $(PNR_WORK)/$*/row.md; exit $$status

pnr-engine: pnr-place-msl_engine

# Global placement and the flow's repair only, with the worst path of every unit
pnr-place-%:
	@mkdir -p $(PNR_WORK)/$*
	$(SYN_NICE) $(PNR_FLOW) $(PNR_WORK)/results/asap7/$*/base/3_4_place_resized.odb
	$(SYN_NICE) $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/engine/report.tcl) \
	  > $(PNR_WORK)/$*/timing.txt 2>&1
	python3 scripts/place_report.py $(PNR_WORK)/$*/timing.txt $*

# Clock tree and global route, timed at both corners on the global route's parasitics by a hook at the
# end of that step
pnr-grt-%:
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_WORK)/$*/grt_row.md $(PNR_WORK)/$*/grt_timing.txt
	$(SYN_NICE) $(PNR_FLOW) POST_GLOBAL_ROUTE_TCL=$(abspath syn/pnr/report.tcl) \
	  $(PNR_WORK)/results/asap7/$*/base/5_1_grt.odb > $(PNR_WORK)/$*/grt_flow.log 2>&1 \
	  || (tail -20 $(PNR_WORK)/$*/grt_flow.log; false)
	sed -n '/^SECTION design$$/,/^SECTION end$$/p' $(PNR_WORK)/logs/asap7/$*/base/5_1_grt.log \
	  > $(PNR_WORK)/$*/grt_timing.txt
	python3 scripts/pnr_report.py $(PNR_WORK) $* "$(PNR_CORNERS)" grt > $(PNR_WORK)/$*/grt_row.md; \
	  status=$$?; cat $(PNR_WORK)/$*/grt_row.md; exit $$status
