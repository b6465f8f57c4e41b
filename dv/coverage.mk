COV_BUILD ?= build_cov
COV_JOBS ?= $(shell nproc)
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90
COV_TIMEOUT ?= 900
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

# The testbenches carry no timescale, and Verilator's default of 1ps would
# round their sub-cycle delays to whole picoseconds and race the clock.
# Registers start from random values drawn from the run's seed.
COV_VFLAGS := --main --exe --timing --timescale 1ns/1ps --assert \
	--coverage-line --coverage-user --x-assign unique --x-initial unique \
	-Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-ZERODLY dv/coverage_waivers.vlt
# Constructor and coverage set-up code runs once, and at -O1 its largest file
# of the top-level build takes minutes to compile, so it is built at -O0.
COV_CXXFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_RUNFLAGS = +verilator+rand+reset+2 +verilator+seed+$(1)

# The top-level tests join once the top file list exists. A test listed as a
# known failure still runs, but its data stays out of the merge.
# The clear build has a testbench build of its own, and its tests run in the
# same folders as those of the encrypted build, under their own names. Runs on
# further seeds (NAME.SEED) stay out, as they do for the encrypted build, but
# the random test runs on the coverage seed on each build.
COV_UNITS := $(UNIT_TESTS)
COV_TOPS := $(if $(wildcard rtl/bfh_top_enc.f),$(TOP_TESTS) random)
COV_CLEAR_TOPS := $(if $(wildcard rtl/bfh_top_clear.f),\
	$(foreach test,$(TOP_CLEAR_TESTS),$(if $(suffix $(test)),,$(test))) random_clear)
COV_KNOWN := $(filter $(TOP_KNOWN_FAIL),$(COV_TOPS) $(COV_CLEAR_TOPS))

.PHONY: coverage cov-runs cov-build-top cov-build-clear $(COV_UNITS:%=cov-unit-%) \
	$(COV_TOPS:%=cov-top-%) $(COV_TOPS:%=cov-gen-%) $(COV_CLEAR_TOPS:%=cov-top-%) \
	$(COV_CLEAR_TOPS:%=cov-gen-%)

# REPORT
# Only runs that passed reach the merge, and the report fails on any run
# that did not, known failures aside.
# Run alone, the target starts COV_JOBS runs at a time; under make -j it
# shares make's job slots. Asked for with other checks, it waits for them.
coverage: | $(filter lint test elab,$(MAKECMDGOALS))
	@rm -rf $(COV_BUILD); mkdir -p $(COV_BUILD)/merged
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(if $(filter -j%,$(MAKEFLAGS)),,-j$(COV_JOBS)) cov-runs
	@data=$$(ls $(COV_BUILD)/unit/*/cov_*.dat $(COV_BUILD)/top/*/cov.dat 2>/dev/null); \
	  if [ -n "$$data" ]; then \
	    $(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged/coverage.dat $$data && \
	    $(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/merged/coverage.info \
	      $(COV_BUILD)/merged/coverage.dat && \
	    $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate --annotate-min 1 \
	      $(COV_BUILD)/merged/coverage.dat > /dev/null; \
	  fi
	@$(PYTHON) dv/cov_report.py --build $(COV_BUILD) --line-min $(COV_LINE_MIN) \
	  --branch-min $(COV_BRANCH_MIN) --units "$(COV_UNITS)" --tops "$(COV_TOPS)" \
	  --clear-tops "$(COV_CLEAR_TOPS)" --known "$(COV_KNOWN)"

cov-runs: $(if $(COV_TOPS),cov-build-top) $(if $(COV_CLEAR_TOPS),cov-build-clear) \
	$(COV_UNITS:%=cov-unit-%) $(COV_TOPS:%=cov-top-%) $(COV_CLEAR_TOPS:%=cov-top-%)

# UNIT TESTS
# A run counts when the model exits 0 and printed its PASS line. Each step
# leaves its status in a file, so the report sees every unit.
$(COV_UNITS:%=cov-unit-%): cov-unit-%:
	@mkdir -p $(COV_BUILD)/unit/$*
	@echo "coverage build $*"
	@dir=$(COV_BUILD)/unit/$*; \
	  $(VERILATOR) $(COV_VFLAGS) --top-module tb_$* -f dv/unit/$*/files.f \
	    -Mdir $$dir/obj > $$dir/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $$dir/obj -f Vtb_$*.mk $(COV_CXXFLAGS) \
	    >> $$dir/build.log 2>&1; \
	  echo $$? > $$dir/build.rc
	@dir=$(COV_BUILD)/unit/$*; \
	  if [ -f dv/unit/$*/gen.py ]; then \
	    $(PYTHON) dv/unit/$*/gen.py $$dir > $$dir/gen.log 2>&1; echo $$? > $$dir/gen.rc; fi; \
	  for seed in $(or $(UNIT_SEEDS_$*),$(SEED)); do \
	    if [ "$$(cat $$dir/build.rc)" != 0 ]; then echo skipped > $$dir/run_$$seed.rc; continue; fi; \
	    echo "coverage run $* seed $$seed"; \
	    timeout $(COV_TIMEOUT) $$dir/obj/Vtb_$* $(call COV_RUNFLAGS,$$seed) \
	      +verilator+coverage+file+$$dir/cov_$$seed.dat +outdir=$$dir > $$dir/sim_$$seed.log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && ! grep -q "^PASS tb_$*" $$dir/sim_$$seed.log; then rc=nopass; fi; \
	    echo $$rc > $$dir/run_$$seed.rc; \
	    if [ $$rc != 0 ]; then rm -f $$dir/cov_$$seed.dat; fi; \
	  done

# TOP-LEVEL TESTS
cov-build-top:
	@mkdir -p $(COV_BUILD)/top
	@echo "coverage build top"
	@dir=$(COV_BUILD)/top; \
	  $(VERILATOR) $(COV_VFLAGS) --top-module tb_top -f dv/top/files.f \
	    -Mdir $$dir/obj > $$dir/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $$dir/obj -f Vtb_top.mk $(COV_CXXFLAGS) \
	    >> $$dir/build.log 2>&1; \
	  echo $$? > $$dir/build.rc

$(COV_TOPS:%=cov-gen-%): cov-gen-%:
	@mkdir -p $(COV_BUILD)/top/$*
	@dir=$(COV_BUILD)/top/$*; \
	  $(PYTHON) dv/gen/gen.py --test $* --seed $(TOP_SEED) --out $$dir > $$dir/gen.log 2>&1; \
	  echo $$? > $$dir/gen.rc

$(COV_TOPS:%=cov-top-%): cov-top-%: cov-build-top cov-gen-%
	@dir=$(COV_BUILD)/top/$*; \
	  if [ "$$(cat $(COV_BUILD)/top/build.rc)" != 0 ]; then echo skipped > $$dir/run.rc; exit 0; fi; \
	  echo "coverage run top $* seed $(TOP_SEED)"; \
	  timeout $(COV_TIMEOUT) $(COV_BUILD)/top/obj/Vtb_top $(call COV_RUNFLAGS,$(TOP_SEED)) \
	    +verilator+coverage+file+$$dir/cov.dat +outdir=$$dir > $$dir/sim.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && ! grep -q "^PASS $*$$" $$dir/sim.log; then rc=nopass; fi; \
	  echo $$rc > $$dir/run.rc; \
	  if [ $$rc != 0 ] || echo " $(COV_KNOWN) " | grep -q " $* "; then rm -f $$dir/cov.dat; fi

# CLEAR BUILD
cov-build-clear:
	@mkdir -p $(COV_BUILD)/top_clear
	@echo "coverage build top, clear build"
	@dir=$(COV_BUILD)/top_clear; \
	  $(VERILATOR) $(COV_VFLAGS) --top-module tb_top -f dv/top/files_clear.f \
	    -Mdir $$dir/obj > $$dir/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $$dir/obj -f Vtb_top.mk $(COV_CXXFLAGS) \
	    >> $$dir/build.log 2>&1; \
	  echo $$? > $$dir/build.rc

$(COV_CLEAR_TOPS:%=cov-gen-%): cov-gen-%:
	@mkdir -p $(COV_BUILD)/top/$*
	@dir=$(COV_BUILD)/top/$*; \
	  $(PYTHON) dv/gen/gen.py --test $(patsubst %_clear,%,$*) --clear --seed $(TOP_SEED) \
	    --name $* --out $$dir > $$dir/gen.log 2>&1; \
	  echo $$? > $$dir/gen.rc

$(COV_CLEAR_TOPS:%=cov-top-%): cov-top-%: cov-build-clear cov-gen-%
	@dir=$(COV_BUILD)/top/$*; \
	  if [ "$$(cat $(COV_BUILD)/top_clear/build.rc)" != 0 ]; then echo skipped > $$dir/run.rc; exit 0; fi; \
	  echo "coverage run top $* seed $(TOP_SEED), clear build"; \
	  timeout $(COV_TIMEOUT) $(COV_BUILD)/top_clear/obj/Vtb_top $(call COV_RUNFLAGS,$(TOP_SEED)) \
	    +verilator+coverage+file+$$dir/cov.dat +outdir=$$dir > $$dir/sim.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && ! grep -q "^PASS $*$$" $$dir/sim.log; then rc=nopass; fi; \
	  echo $$rc > $$dir/run.rc; \
	  if [ $$rc != 0 ] || echo " $(COV_KNOWN) " | grep -q " $* "; then rm -f $$dir/cov.dat; fi
