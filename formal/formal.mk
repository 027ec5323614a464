# Constant-time proof by self-composition of two engines at 16-bit words
FORMAL_DIR := $(BUILD)/formal
FORMAL_CT_LIMIT ?= 3600
FORMAL_CT_CI_LIMIT ?= 1800
FORMAL_CT_MEMORY_KB ?= 8000000
FORMAL_CT_RTL := rtl/pkg/msl_pkg.sv rtl/pkg/msl_curve_pkg.sv $(FORMAL_DIR)/msl_ucode_pkg.sv \
                 $(filter rtl/if/%,$(shell cat rtl/common.f)) \
                 $(filter-out -f%,$(shell sed 's/^-f /-f/' rtl/lib/lib.f)) \
                 $(filter-out rtl/chk/%,$(shell cat rtl/engine/datapath.f rtl/engine/mmul.f rtl/engine/engine.f)) \
                 formal/msl_ct_miter.sv

.PHONY: formal-ct formal-ct-ci formal-ct-leak formal-ct-setup

# The 16-bit program is assembled into the build folder only
formal-ct-setup:
	@mkdir -p $(FORMAL_DIR)
	@python3 scripts/ucode_asm.py rtl/ucode/ct_w16.py --out $(FORMAL_DIR)/msl_ucode_pkg.sv
	@{ echo "+incdir+$(CURDIR)/formal"; for file in $(FORMAL_CT_RTL); do \
	  case $$file in /*) echo $$file ;; *) echo $(CURDIR)/$$file ;; esac; done; } \
	  >$(FORMAL_DIR)/ct_files.f
	@cp formal/ct.sby $(FORMAL_DIR)/ct.sby

# Both engines are elaborated and prepared once, flattened, for every task of the proof.
# Small arrays are mapped to flops, because as memory cells they form false loops
# (multiplier slot state) and one-element arrays break the SMT export. Only the
# operand RAM banks stay memories. The memory cap keeps a run from taking the
# shared machine down with it. The passes of prep are spelled out without its stat and
# check, which only report, and without proc, because read_slang leaves no processes.
# The netlist written is byte for byte the one prep gives.
FORMAL_CT_MODEL_SCRIPT = read_slang --top msl_ct_miter -f $(FORMAL_DIR)/ct_files.f; \
  hierarchy -check -top msl_ct_miter; future; opt_expr -keepdc; opt_clean; opt -noff -keepdc; \
  wreduce -keepdc; opt_clean; memory_collect; opt -noff -keepdc -fast; sort; \
  memory_map t:$$mem_v2 n:*storage* %d t:$$mem_v2 n:*u_queue.storage %i %u; opt -fast; async2sync

$(FORMAL_DIR)/ct_model.il: formal-ct-setup
	@echo "elaborating the proof harness"
	@ulimit -v $(FORMAL_CT_MEMORY_KB) && nice -n 5 yosys -q -l $(FORMAL_DIR)/ct_model.log \
	  -p '$(FORMAL_CT_MODEL_SCRIPT); write_rtlil $@' \
	  || { echo "TEST formal_ct FAIL harness does not elaborate, see $(FORMAL_DIR)/ct_model.log"; exit 1; }

# The unbounded proof adds the relational invariant: every flop of engine a equals its
# twin in engine b, except the data registers listed in formal/ct_data_regs.txt
FORMAL_CT_INVARIANT = python3 formal/ct_relational.py $(1)/ct_model.il formal/ct_data_regs.txt \
  --bounds formal/ct_bounds.txt --out $(1)/ct_induct.il --list $(1)/ct_compared.txt

$(FORMAL_DIR)/ct_induct.il: $(FORMAL_DIR)/ct_model.il formal/ct_relational.py formal/ct_data_regs.txt \
  formal/ct_bounds.txt
	@$(call FORMAL_CT_INVARIANT,$(FORMAL_DIR)) \
	  || { echo "TEST formal_ct FAIL relational invariant not built"; exit 1; }

formal-ct: $(FORMAL_DIR)/ct_induct.il
	@formal/run_ct.sh full $(FORMAL_DIR) $(FORMAL_CT_LIMIT) $(FORMAL_CT_MEMORY_KB)

formal-ct-ci: $(FORMAL_DIR)/ct_model.il
	@formal/run_ct.sh ci $(FORMAL_DIR) $(FORMAL_CT_CI_LIMIT) $(FORMAL_CT_MEMORY_KB)

# The harness with the relational invariant on a copy of the tree with a planted leak, which
# must give a counterexample from reset
FORMAL_LEAK_DIR := $(FORMAL_DIR)/leak
FORMAL_CT_LEAK ?= staging

formal-ct-leak: formal-ct-setup
	@python3 formal/ct_leak.py --leak $(FORMAL_CT_LEAK) --out $(FORMAL_LEAK_DIR)
	@sed 's|^$(CURDIR)/rtl/|$(abspath $(FORMAL_LEAK_DIR))/rtl/|' $(FORMAL_DIR)/ct_files.f \
	  >$(FORMAL_LEAK_DIR)/ct_files.f
	@cp formal/ct.sby $(FORMAL_LEAK_DIR)/ct.sby
	@ulimit -v $(FORMAL_CT_MEMORY_KB) && nice -n 5 yosys -q -l $(FORMAL_LEAK_DIR)/ct_model.log \
	  -p '$(subst $(FORMAL_DIR)/ct_files.f,$(FORMAL_LEAK_DIR)/ct_files.f,$(FORMAL_CT_MODEL_SCRIPT)); write_rtlil $(FORMAL_LEAK_DIR)/ct_model.il' \
	  || { echo "TEST formal_ct_leak FAIL harness does not elaborate, see $(FORMAL_LEAK_DIR)/ct_model.log"; exit 1; }
	@$(call FORMAL_CT_INVARIANT,$(FORMAL_LEAK_DIR)) \
	  || { echo "TEST formal_ct_leak FAIL relational invariant not built"; exit 1; }
	@formal/run_ct.sh leak $(FORMAL_LEAK_DIR) $(FORMAL_CT_CI_LIMIT) $(FORMAL_CT_MEMORY_KB)

# The harness in Verilator on random secrets, which also measures the program's length
FORMAL_SIM_VFLAGS := --binary --timing --assert -O2 -Wno-fatal -j $(JOBS) --x-assign unique \
                     --x-initial unique -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                     -Iformal

.PHONY: formal-ct-sim

formal-ct-sim: formal-ct-setup
	@sed "s|^-f rtl/pkg/engine_pkgs.f|rtl/pkg/msl_curve_pkg.sv\n$(FORMAL_DIR)/msl_ucode_pkg.sv|" \
	  rtl/common.f >$(FORMAL_DIR)/common.f
	@BUILD=$(BUILD) scripts/run_test.sh $@ bash -c '\
	  $(VERILATOR) $(FORMAL_SIM_VFLAGS) --top-module msl_ct_miter_tb --Mdir $(FORMAL_DIR)/sim \
	    -o msl_ct_miter_tb -f $(FORMAL_DIR)/common.f -f rtl/lib/lib_chk.f \
	    $(addprefix -f ,$(sort $(wildcard rtl/engine/*.f))) formal/msl_ct_miter.sv \
	    formal/msl_ct_miter_tb.sv && \
	  $(FORMAL_DIR)/sim/msl_ct_miter_tb'
