# GATE LEVEL (outside CI)
# The synthesized netlist of the encrypted top in the simulator, with the
# platform's cell models and the RAM macro models. gates-top runs one
# top-level test through the top-level testbench, checked by the reference
# model. gates-reset starts the netlist from unknown values, holds and
# releases reset, and checks that every control output is known.
# Synthesize first: make synth-bfh_top_enc. A netlist older than any file of
# rtl/ is refused, so a pass always belongs to the RTL in the tree.
GATES_NETLIST ?= $(BUILD)/synth/bfh_top_enc/netlist.v
GATES_TEST ?= timing
GATES_DIR = $(BUILD)/gates

.PHONY: gates gates-top gates-reset

gates_netlist_check = test -s $(GATES_NETLIST) || \
	  { echo "FAIL $(1): no netlist $(GATES_NETLIST)"; exit 1; }; \
	newer=$$(find rtl -newer $(GATES_NETLIST) -type f | head -1); \
	test -z "$$newer" || { echo "FAIL $(1): $$newer is newer than $(GATES_NETLIST)"; exit 1; }

gates: gates-top gates-reset

gates-top:
	@$(call gates_netlist_check,gates-top)
	@rm -rf $(GATES_DIR)/$(GATES_TEST); mkdir -p $(GATES_DIR)/$(GATES_TEST)
	@echo "gates-top $(GATES_TEST) seed $(TOP_SEED) on $(GATES_NETLIST)"
	@$(PYTHON) dv/gen/gen.py --test $(GATES_TEST) --seed $(TOP_SEED) --out $(GATES_DIR)/$(GATES_TEST) \
	  > $(GATES_DIR)/$(GATES_TEST)/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $(GATES_DIR)/$(GATES_TEST) >> $(GATES_DIR)/$(GATES_TEST)/gen.log 2>&1 || \
	  { cat $(GATES_DIR)/$(GATES_TEST)/gen.log; echo "FAIL gates-top: scenario"; exit 1; }
	@start=$$(date +%s); \
	$(call gate_sim_run,dv/gates/files_top.f,tb_top,$(TOP_SEED),$(GATES_DIR)/$(GATES_TEST),$(GATES_NETLIST)) \
	  > $(GATES_DIR)/$(GATES_TEST)/sim.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -ne 0 ] || ! grep -q "^PASS $(GATES_TEST)$$" $(GATES_DIR)/$(GATES_TEST)/sim.log; then \
	  grep -m 20 -E "ERROR|Error|error|FAIL" $(GATES_DIR)/$(GATES_TEST)/sim.log; \
	  echo "FAIL gates-top $(GATES_TEST) after $$seconds s"; exit 1; fi; \
	grep -E "^MEASURE" $(GATES_DIR)/$(GATES_TEST)/sim.log; \
	echo "PASS gates-top $(GATES_TEST) in $$seconds s"

gates-reset:
	@$(call gates_netlist_check,gates-reset)
	@rm -rf $(GATES_DIR)/reset; mkdir -p $(GATES_DIR)/reset
	@echo "gates-reset on $(GATES_NETLIST)"
	@start=$$(date +%s); \
	$(call gate_sim_run,dv/gates/files_reset.f,tb_gates_reset,$(TOP_SEED),$(GATES_DIR)/reset,$(GATES_NETLIST)) \
	  > $(GATES_DIR)/reset/sim.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_gates_reset$$" $(GATES_DIR)/reset/sim.log; then \
	  grep -m 20 -E "ERROR|Error|error|FAIL" $(GATES_DIR)/reset/sim.log; \
	  echo "FAIL gates-reset after $$seconds s"; exit 1; fi; \
	grep -E "^NOTE" $(GATES_DIR)/reset/sim.log; \
	echo "PASS gates-reset in $$seconds s"
