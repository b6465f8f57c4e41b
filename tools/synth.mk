# SYNTHESIS (outside CI)
# The full top and each unit on its own, at the slow corner with the RAMs as
# macros. Results and reports go to $(BUILD)/synth/NAME.
SYNTH_TOP ?= bfh_top_enc
SYNTH_UNITS ?= bfh_rx_parse bfh_key_store bfh_aes_ctr bfh_ghash bfh_verdict_buf \
	bfh_seq_arb bfh_gap_mgr bfh_reorder bfh_deliver bfh_retx_if bfh_csr
SYNTH_LIST ?= rtl/$(SYNTH_TOP).f
SYNTH_DIR = $(BUILD)/synth
SYNTH_RUNS = $(SYNTH_TOP) $(SYNTH_UNITS)

.PHONY: synth $(SYNTH_RUNS:%=synth-%)

# Negative slack is printed with its paths but does not fail the target. A
# failed run or a missing timing report does.
synth: $(SYNTH_RUNS:%=synth-%)
	@for run in $(SYNTH_RUNS); do head -1 $(SYNTH_DIR)/$$run/summary.txt; done \
	  > $(SYNTH_DIR)/summary.txt
	@for run in $(SYNTH_RUNS); do \
	  if head -1 $(SYNTH_DIR)/$$run/summary.txt | grep -q "NEGATIVE SLACK"; then \
	    echo; cat $(SYNTH_DIR)/$$run/summary.txt; fi; \
	done
	@echo; echo "slack in ps, estimate of the layout and static before repair"
	@cat $(SYNTH_DIR)/summary.txt

$(SYNTH_RUNS:%=synth-%): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(SYNTH_DIR)/$*/*.txt $(SYNTH_DIR)/$*/netlist.v
	@echo "synth $*"
	@start=$$(date +%s); \
	if ! TMPDIR=/tmp gatesyn tools/synth.tcl $* $(SYNTH_LIST) $(SYNTH_DIR)/$* \
	    > $(SYNTH_DIR)/$*/synth.log 2>&1; then \
	  tail -20 $(SYNTH_DIR)/$*/synth.log; echo "FAIL synth $*"; exit 1; fi; \
	echo "synth $* took $$(( $$(date +%s) - start )) s"
	@grep -q "slack (" $(SYNTH_DIR)/$*/timing.txt || \
	  { echo "FAIL synth $*: no timed path in timing.txt"; exit 1; }
	@grep -q "^Path from .* slack" $(SYNTH_DIR)/$*/estimate.txt || \
	  { echo "FAIL synth $*: no timed path in estimate.txt"; exit 1; }
	@test -s $(SYNTH_DIR)/$*/summary.txt || \
	  { echo "FAIL synth $*: no summary"; exit 1; }

-include tools/pnr.mk
