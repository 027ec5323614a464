# Equivalence proofs of the surviving mutant rows
MUTANT_EQUIV_ROWS ?= 31 23 7 22 21
MUTANT_EQUIV_SECONDS ?= 600
MUTANT_EQUIV_PROVED := $(shell awk -F'\t' '/^id\t/ { for (i = 1; i <= NF; i++) if ($$i == "verdict") column = i } !/^\#/ && column && $$column == "proved" {print $$1}' dv/mutants/equiv/rows.tsv)

.PHONY: mutants-equiv mutants-equiv-proved

# Each row runs under its own time limit and a 3 GB memory cap set by the script
mutants-equiv:
	@EQUIV_SECONDS=$(MUTANT_EQUIV_SECONDS) nice -n 5 python3 scripts/mutants.py equiv \
	  --build $(BUILD)/mutants/equiv $(MUTANT_EQUIV_ROWS)

# Only the rows marked proved in the settings table
mutants-equiv-proved:
	@EQUIV_SECONDS=$(MUTANT_EQUIV_SECONDS) nice -n 5 python3 scripts/mutants.py equiv \
	  --build $(BUILD)/mutants/equiv $(MUTANT_EQUIV_PROVED)
