TOP_TESTS := basic loss_peer retx auth throughput throughput_short timing restart \
	heartbeat silent_line truncation flush tiny reset keys
TOP_SEED ?= 1
TOP_DIR = $(BUILD)/top

# Further fixed seeds of some tests, named TEST.SEED
TOP_RERUNS := throughput.3

.PHONY: top top-model_check $(TOP_TESTS:%=top-%) $(TOP_RERUNS:%=top-%)

top: top-model_check $(TOP_TESTS:%=top-%) $(TOP_RERUNS:%=top-%)
	@fail=0; for t in model_check $(TOP_TESTS) $(TOP_RERUNS); do \
	  if [ "$$(cat $(TOP_DIR)/$$t/rc 2>/dev/null)" = 0 ] && \
	     grep -q "^PASS $$t$$" $(TOP_DIR)/$$t/sim.log; then \
	    echo "PASS top $$t"; \
	  else \
	    echo "FAIL top $$t"; grep -m 8 -E "ERROR|Error|error" $(TOP_DIR)/$$t/*.log; fail=1; \
	  fi; \
	done; \
	grep -h "^MEASURE" $(TOP_TESTS:%=$(TOP_DIR)/%/sim.log) $(TOP_RERUNS:%=$(TOP_DIR)/%/sim.log) \
	  2>/dev/null; \
	exit $$fail

top-model_check:
	@rm -rf $(TOP_DIR)/model_check; mkdir -p $(TOP_DIR)/model_check
	@$(call sim_run,dv/top/model_check.f,tb_model_check,$(TOP_SEED),$(TOP_DIR)/model_check,tb_model_check) \
	  > $(TOP_DIR)/model_check/sim.log 2>&1; echo $$? > $(TOP_DIR)/model_check/rc

$(TOP_TESTS:%=top-%): top-%:
	@rm -rf $(TOP_DIR)/$*; mkdir -p $(TOP_DIR)/$*
	@echo "top $* seed $(TOP_SEED)"
	@$(PYTHON) dv/gen/gen.py --test $* --seed $(TOP_SEED) --out $(TOP_DIR)/$* \
	  > $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $(TOP_DIR)/$* >> $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(call sim_run,dv/top/files.f,tb_top,$(TOP_SEED),$(TOP_DIR)/$*,bfh_top_enc) \
	  > $(TOP_DIR)/$*/sim.log 2>&1; echo $$? > $(TOP_DIR)/$*/rc

$(TOP_RERUNS:%=top-%): top-%:
	@rm -rf $(TOP_DIR)/$*; mkdir -p $(TOP_DIR)/$*
	@echo "top $(basename $*) seed $(subst .,,$(suffix $*))"
	@$(PYTHON) dv/gen/gen.py --test $(basename $*) --seed $(subst .,,$(suffix $*)) --name $* \
	  --out $(TOP_DIR)/$* > $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $(TOP_DIR)/$* >> $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(call sim_run,dv/top/files.f,tb_top,$(subst .,,$(suffix $*)),$(TOP_DIR)/$*,bfh_top_enc) \
	  > $(TOP_DIR)/$*/sim.log 2>&1; echo $$? > $(TOP_DIR)/$*/rc
