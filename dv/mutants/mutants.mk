# MUTANTS
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 180
MUTANT_PROOF_TIMEOUT ?= 600
MUTANT_UNITS ?= $(UNIT_TESTS) core

# Asked for with other checks, the target waits for them, because its runs
# have wall-clock limits.
.PHONY: mutants
mutants: | $(filter lint test elab coverage formal,$(MAKECMDGOALS))
	PYTHON=$(PYTHON) $(PYTHON) dv/mutants/run.py --table dv/mutants/table.csv --out $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --proof-timeout $(MUTANT_PROOF_TIMEOUT) --units $(MUTANT_UNITS)
