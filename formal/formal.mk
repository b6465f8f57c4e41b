# FORMAL
# Each run is an sby task. A failed, undecided or erroring proof, or an
# unreached cover, ends sby with a non-zero status and stops the target.
# The tasks are independent. Run alone, the target starts FORMAL_JOBS of them
# at a time; under make -j they share make's job slots. Asked for with other
# checks, it waits for them.
FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_JOBS ?= $(shell nproc)
FORMAL_SEQ_TASKS := generation bounded cover pipeline
FORMAL_GAP_TASKS := table timers deadlines past bound lemma report cover
FORMAL_SELECT_TASKS := helpers passes small_helpers wait_gap wait_flush_0 wait_flush_1 \
  wait_exhaust_0 wait_exhaust_1 wait
FORMAL_VBUF_TASKS := bounded cover small_bounded small_cover

# Known failures and undecided proofs, each with its reason. They run apart
# from the gating target and fail until they prove.
FORMAL_KNOWN := seq-core vbuf-report vbuf-outputs vbuf-small_report vbuf-small_outputs
FORMAL_REASON_seq-core := k-induction gave no result on the core invariants of the sequencing core in 15 minutes
FORMAL_REASON_vbuf-report := abc pdr gave no result on the verdict buffer's report checks in 15 minutes
FORMAL_REASON_vbuf-outputs := abc pdr gave no result on the verdict buffer's beat checks in 5 minutes
FORMAL_REASON_vbuf-small_report := abc pdr gave no result on the report checks at two slots in 10 minutes
FORMAL_REASON_vbuf-small_outputs := abc pdr gave no result on the beat checks at two slots in 20 minutes

.PHONY: formal formal-runs formal-known
formal: | $(filter lint test elab coverage,$(MAKECMDGOALS))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(if $(filter -j%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) formal-runs

formal-runs: $(FORMAL_SEQ_TASKS:%=formal-seq-%) $(FORMAL_GAP_TASKS:%=formal-gap-%) \
  $(FORMAL_SELECT_TASKS:%=formal-select-%) $(FORMAL_VBUF_TASKS:%=formal-vbuf-%)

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

formal-vbuf-%:
	@mkdir -p $(FORMAL_DIR)
	cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/vbuf_$* bfh_vbuf.sby $*

formal-known-%:
	@echo "known failure $*: $(FORMAL_REASON_$*)"
	@$(MAKE) --no-print-directory formal-$*
