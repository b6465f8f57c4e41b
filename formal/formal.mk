# FORMAL
# Each run is an sby task. A failed, undecided or erroring proof, or an
# unreached cover, ends sby with a non-zero status and stops the target.
# The tasks are independent. Run alone, the target starts FORMAL_JOBS of them
# at a time; under make -j they share make's job slots. Asked for with other
# checks, it waits for them.
FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_JOBS ?= $(shell nproc)
FORMAL_SEQ_TASKS := generation bounded cover
FORMAL_GAP_TASKS := table timers deadlines past bound lemma report cover
FORMAL_SELECT_TASKS := helpers passes small_helpers wait_gap wait_flush_0 wait_flush_1 \
  wait_exhaust_0 wait_exhaust_1 wait

# Known failures and undecided proofs, each with its reason. They run apart
# from the gating target and fail until they prove.
FORMAL_KNOWN :=

.PHONY: formal formal-runs formal-known
formal: | $(filter lint test elab coverage,$(MAKECMDGOALS))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(if $(filter -j%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) formal-runs

formal-runs: $(FORMAL_SEQ_TASKS:%=formal-seq-%) $(FORMAL_GAP_TASKS:%=formal-gap-%) \
  $(FORMAL_SELECT_TASKS:%=formal-select-%)

formal-known: $(FORMAL_KNOWN:%=formal-known-%)

formal-seq-%:
	@mkdir -p $(FORMAL_DIR)
	cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/seq_$* bfh_seq.sby $*

formal-gap-%:
	@mkdir -p $(FORMAL_DIR)
	cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/gap_$* bfh_gap.sby $*

formal-select-%:
	@mkdir -p $(FORMAL_DIR)
	cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/select_$* bfh_select.sby $*

formal-known-%:
	@echo "known failure $*: $(FORMAL_REASON_$*)"
	@$(MAKE) --no-print-directory formal-$*
