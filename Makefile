BUILD ?= build
PYTHON ?= python3
SEED ?= 1

include tools/flow.mk

TOPS := bfh_top_enc bfh_top_clear
UNIT_TESTS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

-include dv/unit/*/test.mk
-include dv/top/test.mk
-include formal/formal.mk
-include dv/coverage.mk
-include dv/mutants/mutants.mk
-include tools/synth.mk
-include dv/gates/gates.mk

.PHONY: all lint test elab model unit top clean
all: lint test elab

# LINT
lint: $(TOPS:%=lint-%)

lint-%:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$*.f --top-module $*
	slang --quiet -f rtl/$*.f --top $*

# ELABORATION
elab: $(TOPS:%=elab-%)

elab-%:
	$(call elab_run,rtl/$*.f,$*)

# TESTS
# A test passes when the simulator exits 0 and the testbench printed its
# PASS line, which it does only after its checks ran.
test: unit top

unit: $(UNIT_TESTS:%=unit-%)

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$*; fi
	@for seed in $(or $(UNIT_SEEDS_$*),$(SEED)); do \
	  echo "unit $* seed $$seed"; \
	  $(call sim_run,dv/unit/$*/files.f,tb_$*,$$seed,$(BUILD)/unit/$*,$(UNIT_DUT_$*)) \
	    > $(BUILD)/unit/$*/sim_$$seed.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_$*" $(BUILD)/unit/$*/sim_$$seed.log; then \
	    tail -40 $(BUILD)/unit/$*/sim_$$seed.log; echo "FAIL unit $* seed $$seed"; exit 1; fi; \
	  grep -E "^(PASS|MEASURE)" $(BUILD)/unit/$*/sim_$$seed.log; \
	done

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
