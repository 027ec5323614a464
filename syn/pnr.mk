# Units through the OpenROAD flow on ASAP7 to routing, one at a time, with a verdict from their reports,
# then the gate-level checks of syn/gls.mk (not part of test). pnr-engine takes msl_engine to global
# placement only.
PNR_WORK := $(abspath $(BUILD)/pnr)
PNR_CORNERS := WC BC
PNR_ENGINE_LISTS := rtl/common.f rtl/engine/mmul.f rtl/engine/datapath.f rtl/engine/engine.f
PNR_HOST_LISTS := rtl/common.f rtl/host/regs_qm.f rtl/host/dma.f rtl/host/dispatch.f

# Every unit is laid out. PNR_UNITS go to detailed routing, whole or at reduced sizes. The units too
# large to route on a 24 GB machine whole also go to global routing at full size (PNR_GRT_UNITS), so
# that a miss of the full-size die is still seen. The README maps each RTL unit to its run.
PNR_UNITS ?= msl_entropy msl_dma msl_keystore_small msl_rot_stage_rd msl_rot_fuse_syn msl_rot_regs_syn \
             msl_rot_window msl_rot_unload_wr msl_mmul_lane_syn msl_mmul_quot_syn msl_mmul_head_syn \
             msl_seq_syn msl_scalar_syn msl_opram msl_regs_small msl_qm_small msl_dispatch_small \
             msl_engine_w16_syn
PNR_GRT_UNITS ?= msl_regs msl_qm msl_dispatch msl_keystore msl_addsub_syn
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
# pin slots of a die at two tracks a pin, so pins go on every track. The register block places its
# pins on two layers each way, so its die is no larger than the others. Its queue configuration leaves
# flops under the 20 % budget, which the clock tree's insertion delay nearly fills, so it builds its
# tree from strong buffers in larger clusters, with one level and about 150 ps less insertion delay
# than the defaults give. That tree suits units without RAM macros only: it clocks the macros later
# than the flops that drive their data pins, by more than the hold repair closes, so the key store
# keeps the default tree. The queue manager keeps the larger die and the default tree: with the
# register block's settings its global route was still removing overflow after nine extra iterations.
PNR_CLOCK_TREE := CTS_BUF_LIST=BUFx12f_ASAP7_75t_R CTS_CLUSTER_SIZE=40 CTS_CLUSTER_DIAMETER=80
PNR_ARGS_msl_regs := IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" $(PNR_CLOCK_TREE)
PNR_UTIL_msl_qm := 25

# The key store's RAM rows are 512 bits wide, so its macros get the platform's halo of 10 um rather
# than the engines' 2 um, to leave routing room for their data pins and the power straps between them.
PNR_HALO_msl_keystore := 10 10
PNR_PINS ?= -min_distance 1 -min_distance_in_tracks

# REDUCED SIZES
# A unit too large to route here whole is laid out at reduced sizes under a name of its own.
# PNR_TOP_<unit> names its module, PNR_SIZES_<unit> the localparams of msl_pkg to set in the unit's
# own copy of the package, and PNR_UCODE_<unit> a program to assemble in place of the product's.
# The register block and the queue manager keep 16 queues and 16 functions. The dispatcher also
# keeps 4 jobs and 2 engines. Its slot bound, stager and unloader are sized by the eight 64-bit
# staging lanes, not by the package, and hold about 40,000 of its cells.
PNR_HOST_SIZES := NUM_FUNCS=16 FUNC_BITS=4 NUM_QUEUES=16 QUEUE_BITS=4
$(foreach unit,msl_regs msl_qm msl_dispatch msl_keystore,$(eval PNR_TOP_$(unit)_small := $(unit)) \
  $(eval PNR_LISTS_$(unit)_small := $(PNR_LISTS_$(unit))))
$(foreach unit,msl_regs msl_qm,$(eval PNR_UTIL_$(unit)_small := 25))
PNR_SIZES_msl_regs_small := $(PNR_HOST_SIZES)
PNR_SIZES_msl_qm_small := $(PNR_HOST_SIZES)
PNR_SIZES_msl_dispatch_small := $(PNR_HOST_SIZES) NUM_JOBS=4 JOB_BITS=2 MAX_ENGINES=2

# The key store keeps 16 of its 32 slots, in 8 RAM macros of 16: whole, its detailed route needs more
# than the machine's 24 GB.
PNR_SIZES_msl_keystore_small := NUM_SLOTS=16 SLOT_BITS=4
PNR_HALO_msl_keystore_small := $(PNR_HALO_msl_keystore)

# The whole engine at the constant-time proof's sizes and program. Its sequencer scoreboard, add/subtract
# unit and operand RAM do not shrink with the word, so it stays near 144,000 cells.
PNR_LISTS_msl_engine_w16_syn := $(PNR_ENGINE_LISTS) syn/engine/msl_engine_w16_syn.sv
PNR_UCODE_msl_engine_w16_syn := rtl/ucode/ct_w16.py

PNR_SWAPS = $(if $(PNR_SIZES_$*),rtl/pkg/msl_pkg.sv=$(PNR_WORK)/$*/msl_pkg.sv) \
            $(if $(PNR_UCODE_$*),rtl/pkg/msl_ucode_pkg.sv=$(PNR_WORK)/$*/msl_ucode_pkg.sv)

PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/engine/config.mk) \
           WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(or $(PNR_TOP_$*),$*) $(if $(PNR_TOP_$*),DESIGN_NICKNAME=$*) \
           PNR_LISTS="$(strip $(PNR_LISTS_$*) $(PNR_SWAPS))" CORNERS="$(PNR_CORNERS)" \
           NUM_CORES=$(PNR_CORES) $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) \
           $(if $(PNR_HALO_$*),MACRO_PLACE_HALO="$(PNR_HALO_$*)") \
           PLACE_PINS_ARGS="$(PNR_PINS)" $(PNR_ARGS_$*)

.PHONY: pnr pnr-engine
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || status=1; \
	done; \
	for unit in $(PNR_GRT_UNITS); do \
	  $(MAKE) --no-print-directory pnr-grt-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory gls-reset gls-test || status=1; \
	for unit in $(PNR_UNITS); do cat $(PNR_WORK)/$$unit/row.md 2>/dev/null || echo "TEST pnr_$$unit FAIL no report"; done; \
	for unit in $(PNR_GRT_UNITS); do cat $(PNR_WORK)/$$unit/grt_row.md 2>/dev/null || echo "TEST pnr_$$unit FAIL no report"; done; \
	exit $$status

# The reduced package and program are replaced only when they change, so a later stage does not
# synthesize the unit again
.NOTINTERMEDIATE: pnr-setup-%
pnr-setup-%:
	@mkdir -p $(PNR_WORK)/$*
	@if [ -n "$(PNR_SIZES_$*)" ]; then \
	  cp rtl/pkg/msl_pkg.sv $(PNR_WORK)/$*/msl_pkg.sv.new; \
	  for size in $(PNR_SIZES_$*); do \
	    sed -i "s/\(localparam int unsigned $${size%%=*} = \)[0-9]*;/\1$${size#*=};/" $(PNR_WORK)/$*/msl_pkg.sv.new; \
	    grep -q "localparam int unsigned $${size%%=*} = $${size#*=};" $(PNR_WORK)/$*/msl_pkg.sv.new \
	      || { echo "TEST pnr_$* FAIL msl_pkg has no $${size%%=*} to reduce"; exit 1; }; \
	  done; \
	  cmp -s $(PNR_WORK)/$*/msl_pkg.sv.new $(PNR_WORK)/$*/msl_pkg.sv \
	    && rm $(PNR_WORK)/$*/msl_pkg.sv.new || mv $(PNR_WORK)/$*/msl_pkg.sv.new $(PNR_WORK)/$*/msl_pkg.sv; \
	fi
	@if [ -n "$(PNR_UCODE_$*)" ]; then \
	  python3 scripts/ucode_asm.py $(PNR_UCODE_$*) --out $(PNR_WORK)/$*/msl_ucode_pkg.sv.new \
	    || { echo "TEST pnr_$* FAIL $(PNR_UCODE_$*) does not assemble"; exit 1; }; \
	  cmp -s $(PNR_WORK)/$*/msl_ucode_pkg.sv.new $(PNR_WORK)/$*/msl_ucode_pkg.sv \
	    && rm $(PNR_WORK)/$*/msl_ucode_pkg.sv.new \
	    || mv $(PNR_WORK)/$*/msl_ucode_pkg.sv.new $(PNR_WORK)/$*/msl_ucode_pkg.sv; \
	fi

pnr-unit-%: pnr-setup-%
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_WORK)/$*/row.md $(PNR_WORK)/$*/timing.txt
	$(SYN_NICE) $(PNR_FLOW) > $(PNR_WORK)/$*/flow.log 2>&1 || (tail -20 $(PNR_WORK)/$*/flow.log; false)
	$(SYN_NICE) $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/report.tcl) > $(PNR_WORK)/$*/timing.txt 2>&1
	python3 scripts/pnr_report.py $(PNR_WORK) $* "$(PNR_CORNERS)" > $(PNR_WORK)/$*/row.md; \
	  status=$$?; cat $(PNR_WORK)/$*/row.md; exit $$status

pnr-engine: pnr-place-msl_engine

# Global placement and the flow's repair only, with the worst path of every unit
pnr-place-%: pnr-setup-%
	@mkdir -p $(PNR_WORK)/$*
	$(SYN_NICE) $(PNR_FLOW) $(PNR_WORK)/results/asap7/$*/base/3_4_place_resized.odb
	$(SYN_NICE) $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/engine/report.tcl) \
	  > $(PNR_WORK)/$*/timing.txt 2>&1
	python3 scripts/place_report.py $(PNR_WORK)/$*/timing.txt $*

# Clock tree and global route, timed at both corners on the global route's parasitics by a hook at the
# end of that step
pnr-grt-%: pnr-setup-%
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_WORK)/$*/grt_row.md $(PNR_WORK)/$*/grt_timing.txt
	$(SYN_NICE) $(PNR_FLOW) POST_GLOBAL_ROUTE_TCL=$(abspath syn/pnr/report.tcl) \
	  $(PNR_WORK)/results/asap7/$*/base/5_1_grt.odb > $(PNR_WORK)/$*/grt_flow.log 2>&1 \
	  || (tail -20 $(PNR_WORK)/$*/grt_flow.log; false)
	sed -n '/^SECTION design$$/,/^SECTION end$$/p' $(PNR_WORK)/logs/asap7/$*/base/5_1_grt.log \
	  > $(PNR_WORK)/$*/grt_timing.txt
	python3 scripts/pnr_report.py $(PNR_WORK) $* "$(PNR_CORNERS)" grt > $(PNR_WORK)/$*/grt_row.md; \
	  status=$$?; cat $(PNR_WORK)/$*/grt_row.md; exit $$status
