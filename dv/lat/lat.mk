# Latency probe runs: make -f Makefile -f dv/lat/lat.mk lat-throughput lat-timing
LAT_TESTS := throughput throughput_short timing
LAT_DIR = $(BUILD)/lat

.PHONY: $(LAT_TESTS:%=lat-%)

$(LAT_TESTS:%=lat-%): lat-%:
	@rm -rf $(LAT_DIR)/$*; mkdir -p $(LAT_DIR)/$*
	@$(PYTHON) dv/gen/gen.py --test $* --seed $(TOP_SEED) --out $(LAT_DIR)/$* \
	  > $(LAT_DIR)/$*/gen.log 2>&1
	@$(call sim_run,dv/lat/files.f,tb_top,$(TOP_SEED),$(LAT_DIR)/$*,bfh_top_enc) $(LAT_ARGS) \
	  > $(LAT_DIR)/$*/sim.log 2>&1; echo $$? > $(LAT_DIR)/$*/rc
	@grep -E "^(MEASURE|NOTE worst|PASS|FAIL)" $(LAT_DIR)/$*/sim.log
	@$(PYTHON) dv/lat/lat_report.py $* $(LAT_DIR)/$*/sim.log > $(LAT_DIR)/$*/report.txt; \
	  head -60 $(LAT_DIR)/$*/report.txt
