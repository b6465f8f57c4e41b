# FORMAL
# Each run is an sby task. A failed, undecided or erroring proof, or an
# unreached cover, ends sby with a non-zero status and stops the target.
FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_SEQ_TASKS := generation bounded cover
FORMAL_GAP_TASKS := bounded

.PHONY: formal
formal: $(FORMAL_SEQ_TASKS:%=formal-seq-%) $(FORMAL_GAP_TASKS:%=formal-gap-%)

formal-seq-%:
	@mkdir -p $(FORMAL_DIR)
	cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/seq_$* bfh_seq.sby $*

formal-gap-%:
	@mkdir -p $(FORMAL_DIR)
	cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/gap_$* bfh_gap.sby $*
