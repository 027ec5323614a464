# Equivalence proofs of the surviving mutant rows
MUTANT_EQUIV_ROWS ?= 31 23 7 22 21
MUTANT_EQUIV_SECONDS ?= 600

.PHONY: mutants-equiv

# Each row runs under its own time limit and a 3 GB memory cap set by the script
mutants-equiv:
	@EQUIV_SECONDS=$(MUTANT_EQUIV_SECONDS) nice -n 5 python3 scripts/mutants.py equiv \
	  --build $(BUILD)/mutants/equiv $(MUTANT_EQUIV_ROWS)
