# EQUIVALENCE (outside CI)
# eqcheck proves the routed netlist of each layout run equal to its RTL, guided
# by the stage files that synthesis wrote for that run. Each pnr-NAME ends with
# equiv-NAME. equiv-synth-NAME proves the synthesized netlist of the same
# run, to tell synthesis from layout when a proof fails. Only exit 0 with an
# EQUIVALENT verdict passes.
# Where the reference's findings name x (a case without a default, a read past
# the end of an array), the job takes an x of the RTL as don't care, as
# synthesis does, and the result line says so. Without such findings an x may
# excuse no value.
EQ_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS = $(addprefix $(EQ_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(sort $(wildcard $(EQ_LIB_DIR)/fakeram*.lib $(EQ_LIB_DIR)/fakeregfile*.lib))
PNR_DIR ?= $(BUILD)/pnr
EQ_BUDGET_S ?= 1800
EQ_RUNS ?= $(PNR_RUNS)

.PHONY: equiv

equiv:
	@test -n "$(strip $(EQ_RUNS))" || { echo "FAIL equiv: no layout runs named"; exit 1; }
	@status=0; $(MAKE) --no-print-directory -k $(EQ_RUNS:%=equiv-%) || status=1; \
	echo; for run in $(EQ_RUNS); do \
	  cat $(PNR_DIR)/$$run/eqcheck/result.txt 2>/dev/null || echo "FAIL $$run: no result"; \
	done | tee $(PNR_DIR)/eqcheck_summary.txt; exit $$status

equiv-%:
	@$(call eq_run,$*,$(PNR_DIR)/$*/results/6_final.v,$(PNR_DIR)/$*/eqcheck,routed)

equiv-synth-%:
	@$(call eq_run,$*,$(PNR_DIR)/$*/synth/netlist.v,$(PNR_DIR)/$*/eqcheck_synth,synthesized)

# $(call eq_run,RUN,NETLIST,WORK_DIR,KIND)
# eqcheck refuses inputs in its working folder and paths through links, so
# the job runs in the real folder with its inputs copied one folder below. The
# stage files are hard links, not copies, because they can be large.
eq_run = \
	test -n "$(PNR_DIR)" || { echo "FAIL $(1): no PNR_DIR"; exit 1; }; \
	work=$$(realpath -m $(3)); rm -rf $$work; mkdir -p $$work/in; \
	echo "FAIL $(1): $(4) netlist, no verdict" > $$work/result.txt; \
	test -s $(2) || { echo "FAIL $(1): no $(2)" | tee $$work/result.txt; exit 1; }; \
	test -d $(PNR_DIR)/$(1)/synth/stages || \
	  { echo "FAIL $(1): no stage files in $(PNR_DIR)/$(1)/synth" | tee $$work/result.txt; exit 1; }; \
	echo "eqcheck $(1) $(4)"; \
	if ! gatesyn ref --top $(call eq_top,$(1)) $(EQ_LIBS:%=--lib %) \
	    -o $$work/in/ref.v --findings $$work/in/ref.found \
	    -f $(PNR_LIST) +define+BFH_RAM_MACROS > $$work/ref.log 2>&1 || \
	    grep -q '^stop' $$work/in/ref.found; then \
	  tail -20 $$work/ref.log; echo "FAIL $(1): reference" | tee $$work/result.txt; exit 1; fi; \
	xs=$$(grep -cE '^(x|undriven|full_case|parallel_case) ' $$work/in/ref.found); \
	if [ $$xs -gt 0 ]; then golden_x=dont_care; how=", x of the RTL as don't care (findings of x: $$xs)"; \
	else golden_x=free; how=""; fi; \
	cp $(2) $$work/in/netlist.v; \
	cp -al $$(realpath $(PNR_DIR)/$(1)/synth/stages) $$work/in/stages; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call eq_top,$(1))'"; \
	  echo "verilog_design2_top: '$(call eq_top,$(1))'"; \
	  echo "liberty_files: [$(subst $(eq_space),$(eq_comma) ,$(strip $(EQ_LIBS:%='%')))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $$work/job.yaml; \
	start=$$(date +%s); \
	(cd $$work && eqcheck --config job.yaml > eqcheck.out 2>&1); rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -o 'Verdict: .*' $$work/eqcheck.out | tail -1); \
	if [ $$rc -eq 0 ] && echo "$$verdict" | grep -q '^Verdict: EQUIVALENT'; then \
	  echo "PROVED $(1): $(4) netlist equal to the RTL in $$seconds s$$how" > $$work/result.txt; \
	else \
	  tail -20 $$work/eqcheck.out; \
	  echo "FAIL $(1): $(4) netlist not proved$$how, eqcheck exit $$rc after $$seconds s: $${verdict:-no verdict}" \
	    > $$work/result.txt; fi; \
	cat $$work/result.txt; grep -q '^PROVED' $$work/result.txt

eq_top = $(or $(call pnr_top,$(1)),$(1))
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,
