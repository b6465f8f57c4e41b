# PLACE AND ROUTE (outside CI)
# gatesyn writes the netlist and its stage files, then laypnr runs the stock
# flow on it with the config in syn/layout, and eqcheck proves the routed
# netlist equal to the RTL. Each run lives in $(BUILD)/pnr/NAME.
include syn/layout/runs.mk
include tools/eqcheck.mk

PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 4
PNR_FLOW_TARGET ?= finish

.PHONY: pnr $(PNR_RUNS:%=pnr-%)

# Every run goes to its end, then the summary lines are printed and the target
# fails if any run failed.
pnr:
	@status=0; $(MAKE) --no-print-directory -k $(PNR_RUNS:%=pnr-%) || status=1; \
	echo; for run in $(PNR_RUNS); do \
	  cat $(PNR_DIR)/$$run/summary.txt 2>/dev/null || echo "FAIL $$run: no summary"; \
	done | tee $(PNR_DIR)/summary.txt; exit $$status

# The flow's own Makefile must run its steps in order and stop at the first
# error, whatever -j and -k make pnr was given. The floorplan's first hook
# aligns the SDC's virtual clock with the clock tree (tools/pnr_align.tcl).
$(PNR_RUNS:%=pnr-%): pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr $* synthesis"
	@echo "FAIL $*: synthesis" > $(PNR_DIR)/$*/summary.txt
	@start=$$(date +%s); \
	if ! TMPDIR=/tmp SYNTH_THREADS=2 gatesyn tools/synth.tcl $(call pnr_top,$*) \
	    $(PNR_LIST) $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/synth/stages \
	    > $(PNR_DIR)/$*/synth/synth.log 2>&1; then \
	  tail -20 $(PNR_DIR)/$*/synth/synth.log; cat $(PNR_DIR)/$*/summary.txt; exit 1; fi; \
	echo "FAIL $*: layout flow" > $(PNR_DIR)/$*/summary.txt; \
	macros=$$(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(PNR_DIR)/$*/synth/netlist.v | sort -u | xargs); \
	echo "pnr $* layout, macros: $${macros:-none}"; \
	if ! $(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/layout/config.mk) \
	    PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl) \
	    OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
	    PNR_NAME=$* PNR_TOP=$(call pnr_top,$*) PNR_MACROS="$$macros" \
	    PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/netlist.v) \
	    WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	    RESULTS_DIR=$(abspath $(PNR_DIR)/$*/results) \
	    REPORTS_DIR=$(abspath $(PNR_DIR)/$*/reports) \
	    LOG_DIR=$(abspath $(PNR_DIR)/$*/logs) \
	    OBJECTS_DIR=$(abspath $(PNR_DIR)/$*/objects) \
	    $(PNR_FLOW_TARGET) > $(PNR_DIR)/$*/flow.log 2>&1; then \
	  grep -E '^\[ERROR|^Error|\*\*\*' $(PNR_DIR)/$*/flow.log | tail -5; \
	  drc=$$(grep -c 'violation type' $(PNR_DIR)/$*/reports/5_route_drc.rpt 2>/dev/null); \
	  echo "FAIL $*: layout flow$${drc:+, $$drc router DRC violations}" > $(PNR_DIR)/$*/summary.txt; \
	  cat $(PNR_DIR)/$*/summary.txt; exit 1; fi; \
	RESULTS_DIR=$(PNR_DIR)/$*/results REPORTS_DIR=$(PNR_DIR)/$*/reports \
	  laypnr -exit tools/pnr_wiring.tcl > $(PNR_DIR)/$*/logs/6_wiring.log 2>&1; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/run_seconds.txt
	@$(PYTHON) syn/layout/check.py $* "$(call pnr_how,$*)" $(PNR_DIR)/$* syn/bfh.sdc \
	  > $(PNR_DIR)/$*/summary.txt; layout=$$?; cat $(PNR_DIR)/$*/summary.txt; \
	$(MAKE) --no-print-directory equiv-$*; equal=$$?; \
	cat $(PNR_DIR)/$*/eqcheck/result.txt >> $(PNR_DIR)/$*/summary.txt; \
	test $$layout -eq 0 -a $$equal -eq 0
