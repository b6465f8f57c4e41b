# MUTANTS
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 180
MUTANT_PROOF_TIMEOUT ?= 600
MUTANT_UNITS ?= $(UNIT_TESTS) core

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/table.csv --out $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --proof-timeout $(MUTANT_PROOF_TIMEOUT) --units $(MUTANT_UNITS)
