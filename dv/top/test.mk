TOP_TESTS := basic loss_peer retx auth throughput throughput_short timing restart \
	heartbeat silent_line truncation flush tiny reset keys drain_fill udp_length \
	heartbeat_gap heartbeat_flood drain_queue gap_table lost_uncovered \
	verdict_fill framing reorder_low_water reorder_full reset_gaps \
	retx_timeout retx_split req_pacing meet_lines meet_flush meet_timer loss_bound \
	throughput_round_trip latency_mixed reset_full flush_full \
	key_rotation key_grace_reply key_grace_reset key_grace_rules drain_backlog drain_reset \
	latency_message latency_streams release_overlap failover reply_stray udp_runt latency_queue
# Tests drawn from failures of the long random runs
TOP_TESTS += retry_range auth_edges reorder_cells low_water_race
# Directed tests of faults that the long runs and the proofs have shown
TOP_TESTS += pad_sweep loss_order low_water_drain failover_park release_start loss_hold
# Directed test of a line's stale timer, which starts when its channel synchronises
TOP_TESTS += stale_start

# Tests of the clear build, which has its own file list. NAME_clear runs the
# scenario NAME with clear frames and no key registers, and NAME_clear.SEED
# runs it on a fixed seed.
TOP_CLEAR_TESTS := clear basic_clear loss_peer_clear retx_clear throughput_clear \
	throughput_short_clear timing_clear restart_clear heartbeat_clear silent_line_clear \
	truncation_clear flush_clear tiny_clear reset_clear drain_fill_clear udp_length_clear \
	heartbeat_gap_clear heartbeat_flood_clear drain_queue_clear gap_table_clear \
	lost_uncovered_clear verdict_fill_clear framing_clear reorder_low_water_clear \
	reorder_full_clear reset_gaps_clear retx_timeout_clear retx_split_clear \
	req_pacing_clear meet_lines_clear meet_flush_clear meet_timer_clear loss_bound_clear \
	throughput_round_trip_clear latency_mixed_clear reset_full_clear flush_full_clear \
	drain_backlog_clear drain_reset_clear latency_message_clear latency_streams_clear \
	release_overlap_clear failover_clear reply_stray_clear udp_runt_clear latency_queue_clear \
	random_clear.1 random_clear.2 random_clear.3 random_clear.7
TOP_CLEAR_TESTS += retry_range_clear auth_edges_clear reorder_cells_clear low_water_race_clear
TOP_CLEAR_TESTS += pad_sweep_clear loss_order_clear low_water_drain_clear failover_park_clear release_start_clear loss_hold_clear
TOP_CLEAR_TESTS += stale_start_clear
# Directed tests of stores of the two lines decided within two cycles
TOP_TESTS += fill_interleave reset_fill
TOP_CLEAR_TESTS += fill_interleave_clear reset_fill_clear
# Tests of the encrypted build with the RAM macro models of the platform in
# place of the behavioural RAMs, as synthesis builds it (the macro tiling of the
# RAM wrappers). NAME_macros runs the scenario NAME on this build.
TOP_MACRO_TESTS := basic_macros tiny_macros retx_macros keys_macros throughput_macros \
	reorder_full_macros random_macros
TOP_SEED ?= 1
TOP_DIR = $(BUILD)/top

# Tests that fail on the current design. Each is listed with its reason in the
# README's known issues. It still runs and prints its result, but does not fail
# the target.
TOP_KNOWN_FAIL :=
TOP_KNOWN_FAIL += failover_park

# Further fixed seeds of some tests, named TEST.SEED
TOP_RERUNS := throughput.3 random.1 random.2 random.3 random.7
# One seed of the long mode of the random test on each build, run by the long
# runs' own targets
TOP_LONG := random_long.1 random_long_clear.1

# Stimulus kept from a long run after shrinking (dv/tests/cases/NAME), run as it
# is on the seed of its run. NAME_clear runs on the clear build.
TOP_CASES := winner_stall_clear
.PHONY: $(TOP_CASES:%=top-%)
case_seed_winner_stall_clear := 4

# The long runs are left off .PHONY, which would keep make from their pattern rules.
.PHONY: top top-model_check $(TOP_TESTS:%=top-%) $(TOP_RERUNS:%=top-%) \
	$(TOP_CLEAR_TESTS:%=top-%) $(TOP_MACRO_TESTS:%=top-%)

top: top-model_check $(TOP_TESTS:%=top-%) $(TOP_RERUNS:%=top-%) $(TOP_CLEAR_TESTS:%=top-%) \
	$(TOP_CASES:%=top-%) $(TOP_LONG:%=top-%) $(TOP_MACRO_TESTS:%=top-%)
	@fail=0; for t in model_check $(TOP_TESTS) $(TOP_RERUNS) $(TOP_CLEAR_TESTS) $(TOP_CASES) \
	    $(TOP_LONG) $(TOP_MACRO_TESTS); do \
	  if [ "$$(cat $(TOP_DIR)/$$t/rc 2>/dev/null)" = 0 ] && \
	     grep -q "^PASS $$t$$" $(TOP_DIR)/$$t/sim.log; then \
	    echo "PASS top $$t"; \
	  elif echo " $(TOP_KNOWN_FAIL) " | grep -q " $$t "; then \
	    echo "KNOWN FAIL top $$t (README, known issues)"; \
	    grep -m 8 -E "ERROR|Error|error" $(TOP_DIR)/$$t/*.log; \
	  else \
	    echo "FAIL top $$t"; grep -m 8 -E "ERROR|Error|error" $(TOP_DIR)/$$t/*.log; fail=1; \
	  fi; \
	done; \
	grep -h "^MEASURE" $(TOP_TESTS:%=$(TOP_DIR)/%/sim.log) $(TOP_RERUNS:%=$(TOP_DIR)/%/sim.log) \
	  $(TOP_CLEAR_TESTS:%=$(TOP_DIR)/%/sim.log) $(TOP_LONG:%=$(TOP_DIR)/%/sim.log) \
	  $(TOP_MACRO_TESTS:%=$(TOP_DIR)/%/sim.log) 2>/dev/null; \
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

clear_seed = $(or $(subst .,,$(suffix $(1))),$(TOP_SEED))

$(TOP_CLEAR_TESTS:%=top-%): top-%:
	@rm -rf $(TOP_DIR)/$*; mkdir -p $(TOP_DIR)/$*
	@echo "top $* seed $(call clear_seed,$*) (clear build)"
	@$(PYTHON) dv/gen/gen.py --test $(patsubst %_clear,%,$(basename $*)) --clear \
	  --seed $(call clear_seed,$*) --name $* --out $(TOP_DIR)/$* \
	  > $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $(TOP_DIR)/$* >> $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(call sim_run,dv/top/files_clear.f,tb_top,$(call clear_seed,$*),$(TOP_DIR)/$*,bfh_top_clear) \
	  > $(TOP_DIR)/$*/sim.log 2>&1; echo $$? > $(TOP_DIR)/$*/rc

$(TOP_MACRO_TESTS:%=top-%): top-%:
	@rm -rf $(TOP_DIR)/$*; mkdir -p $(TOP_DIR)/$*
	@echo "top $* seed $(TOP_SEED) (RAM macro models)"
	@$(PYTHON) dv/gen/gen.py --test $(patsubst %_macros,%,$*) --seed $(TOP_SEED) --name $* \
	  --out $(TOP_DIR)/$* > $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $(TOP_DIR)/$* >> $(TOP_DIR)/$*/gen.log 2>&1 && \
	$(call sim_run,dv/top/files_macros.f,tb_top,$(TOP_SEED),$(TOP_DIR)/$*,bfh_top_enc) \
	  > $(TOP_DIR)/$*/sim.log 2>&1; echo $$? > $(TOP_DIR)/$*/rc

# More seeds of the random test, outside CI: make random-seeds SEEDS="4 5 6"
SEEDS ?= 4 5 6 7 8 9 10 11 12 13
.PHONY: random-seeds
random-seeds:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(SEEDS:%=top-random.%) TOP_RERUNS="$(SEEDS:%=random.%)"
	@for s in $(SEEDS); do \
	  if [ "$$(cat $(TOP_DIR)/random.$$s/rc 2>/dev/null)" = 0 ] && \
	     grep -q "^PASS random.$$s$$" $(TOP_DIR)/random.$$s/sim.log; then \
	    echo "PASS top random.$$s"; \
	  else \
	    echo "FAIL top random.$$s"; grep -m 8 -E "ERROR|Error|error" $(TOP_DIR)/random.$$s/*.log; \
	  fi; \
	done

$(TOP_CASES:%=top-%): top-%:
	@rm -rf $(TOP_DIR)/$*; mkdir -p $(TOP_DIR); cp -r dv/tests/cases/$* $(TOP_DIR)/$*
	@echo "top $* stored case, seed $(case_seed_$*)"
	@$(call sim_run,$(if $(filter %_clear,$*),dv/top/files_clear.f,dv/top/files.f),tb_top,$(case_seed_$*),$(TOP_DIR)/$*,$(if $(filter %_clear,$*),bfh_top_clear,bfh_top_enc)) \
	  > $(TOP_DIR)/$*/sim.log 2>&1; echo $$? > $(TOP_DIR)/$*/rc

# LONG RANDOM RUNS
# The long mode of the random test, outside CI: make random-long SEEDS="21 22"
# runs each seed on both builds (LONG_BUILDS="enc clear"), one simulation per
# seed and build, prints the table of the runs and fails when any run fails.
# Each run's folder keeps its wall time in seconds.
LONG_BUILDS ?= enc clear
LONG_RUNS = $(foreach seed,$(SEEDS),$(if $(filter enc,$(LONG_BUILDS)),random_long.$(seed)) \
	$(if $(filter clear,$(LONG_BUILDS)),random_long_clear.$(seed)))

top-random_long.%:
	@rm -rf $(TOP_DIR)/random_long.$*; mkdir -p $(TOP_DIR)/random_long.$*
	@echo "top random_long seed $*"
	@dir=$(TOP_DIR)/random_long.$*; start=$$(date +%s); \
	$(PYTHON) dv/gen/gen.py --test random_long --seed $* --name random_long.$* --out $$dir \
	  > $$dir/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $$dir >> $$dir/gen.log 2>&1 && \
	$(call sim_run,dv/top/files.f,tb_top,$*,$$dir,bfh_top_enc) > $$dir/sim.log 2>&1; \
	echo $$? > $$dir/rc; echo $$(( $$(date +%s) - start )) > $$dir/seconds

top-random_long_clear.%:
	@rm -rf $(TOP_DIR)/random_long_clear.$*; mkdir -p $(TOP_DIR)/random_long_clear.$*
	@echo "top random_long seed $* (clear build)"
	@dir=$(TOP_DIR)/random_long_clear.$*; start=$$(date +%s); \
	$(PYTHON) dv/gen/gen.py --test random_long --clear --seed $* --name random_long_clear.$* \
	  --out $$dir > $$dir/gen.log 2>&1 && \
	$(PYTHON) dv/gen/check.py $$dir >> $$dir/gen.log 2>&1 && \
	$(call sim_run,dv/top/files_clear.f,tb_top,$*,$$dir,bfh_top_clear) > $$dir/sim.log 2>&1; \
	echo $$? > $$dir/rc; echo $$(( $$(date +%s) - start )) > $$dir/seconds

.PHONY: random-long random-long-all
random-long:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(LONG_RUNS:%=top-%)
	@$(PYTHON) dv/gen/long_table.py --dir $(TOP_DIR) --seeds "$(SEEDS)" --builds "$(LONG_BUILDS)" \
	  | tee $(TOP_DIR)/random_long_table.md
	@fail=0; for t in $(LONG_RUNS); do \
	  if [ "$$(cat $(TOP_DIR)/$$t/rc 2>/dev/null)" != 0 ] || \
	     ! grep -q "^PASS $$t$$" $(TOP_DIR)/$$t/sim.log; then \
	    echo "FAIL top $$t"; grep -m 8 -E "ERROR|Error|error" $(TOP_DIR)/$$t/*.log; fail=1; \
	  fi; \
	done; exit $$fail

# The 40 runs of the README's table: make -j4 random-long-all
LONG_ALL_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20
random-long-all:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) random-long \
	  SEEDS="$(LONG_ALL_SEEDS)" LONG_BUILDS="enc clear"

# Coverage of the long mode alone, outside CI: make random-long-coverage SEEDS="1 2"
# builds both testbenches as the coverage run does, runs the long mode on each
# seed and build, and reports line, branch and cover point figures of these
# runs alone. It fails when a run fails or the report cannot be made, not on
# points that the long mode leaves unhit.
LONG_COV_BUILD ?= $(BUILD)/cov_long
LONG_COV_TIMEOUT ?= 3600
# A model error stops a Verilator run at once, so the runs go on past errors.
LONG_COV_RUNFLAGS = $(call COV_RUNFLAGS,$(1)) +verilator+error+limit+100000
LONG_COV_ENC = $(SEEDS:%=random_long.%)
LONG_COV_CLEAR = $(SEEDS:%=random_long_clear.%)

.PHONY: random-long-coverage long-cov-builds
long-cov-builds:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) COV_BUILD=$(LONG_COV_BUILD) \
	  cov-build-top cov-build-clear

long-cov-random_long.%: long-cov-builds
	@dir=$(LONG_COV_BUILD)/top/random_long.$*; rm -rf $$dir; mkdir -p $$dir; \
	  $(PYTHON) dv/gen/gen.py --test random_long --seed $* --name random_long.$* --out $$dir \
	    > $$dir/gen.log 2>&1; echo $$? > $$dir/gen.rc; \
	  if [ "$$(cat $(LONG_COV_BUILD)/top/build.rc)" != 0 ]; then echo skipped > $$dir/run.rc; exit 0; fi; \
	  echo "coverage run top random_long seed $*"; \
	  timeout $(LONG_COV_TIMEOUT) $(LONG_COV_BUILD)/top/obj/Vtb_top $(call LONG_COV_RUNFLAGS,$*) \
	    +verilator+coverage+file+$$dir/cov.dat +outdir=$$dir > $$dir/sim.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && ! grep -q "^PASS random_long.$*$$" $$dir/sim.log; then rc=nopass; fi; \
	  echo $$rc > $$dir/run.rc

long-cov-random_long_clear.%: long-cov-builds
	@dir=$(LONG_COV_BUILD)/top/random_long_clear.$*; rm -rf $$dir; mkdir -p $$dir; \
	  $(PYTHON) dv/gen/gen.py --test random_long --clear --seed $* --name random_long_clear.$* \
	    --out $$dir > $$dir/gen.log 2>&1; echo $$? > $$dir/gen.rc; \
	  if [ "$$(cat $(LONG_COV_BUILD)/top_clear/build.rc)" != 0 ]; then echo skipped > $$dir/run.rc; exit 0; fi; \
	  echo "coverage run top random_long_clear seed $*"; \
	  timeout $(LONG_COV_TIMEOUT) $(LONG_COV_BUILD)/top_clear/obj/Vtb_top $(call LONG_COV_RUNFLAGS,$*) \
	    +verilator+coverage+file+$$dir/cov.dat +outdir=$$dir > $$dir/sim.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && ! grep -q "^PASS random_long_clear.$*$$" $$dir/sim.log; then rc=nopass; fi; \
	  echo $$rc > $$dir/run.rc

# A run that fails a check still adds its data, because the figures say what the
# stimulus reaches, and the target then fails.
random-long-coverage: $(LONG_COV_ENC:%=long-cov-%) $(LONG_COV_CLEAR:%=long-cov-%)
	@mkdir -p $(LONG_COV_BUILD)/merged
	@$(VERILATOR_COVERAGE) --write $(LONG_COV_BUILD)/merged/coverage.dat \
	  $(LONG_COV_BUILD)/top/*/cov.dat && \
	$(VERILATOR_COVERAGE) --write-info $(LONG_COV_BUILD)/merged/coverage.info \
	  $(LONG_COV_BUILD)/merged/coverage.dat
	@$(PYTHON) dv/cov_report.py --build $(LONG_COV_BUILD) --line-min 0 --branch-min 0 \
	  --units "" --tops "$(LONG_COV_ENC)" --clear-tops "$(LONG_COV_CLEAR)" \
	  > $(LONG_COV_BUILD)/report.txt; \
	  grep -v "^FAIL coverage: cover point never hit" $(LONG_COV_BUILD)/report.txt; \
	  echo "cover points hit: $$(awk '/^== cover points/{on=1; next} /^$$/{on=0} on && $$1 > 0' \
	    $(LONG_COV_BUILD)/report.txt | wc -l) of $$(awk '/^== cover points/{on=1; next} /^$$/{on=0} on' \
	    $(LONG_COV_BUILD)/report.txt | wc -l)"; \
	  ! grep "^FAIL coverage:" $(LONG_COV_BUILD)/report.txt | grep -qv "cover point never hit"
