BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 4
TIMEOUT ?= 900

OUT := $(abspath $(BUILD))
RUMUR_FLAGS := --threads $(THREADS) --pack-state off --set-capacity 268435456
MODEL_CFLAGS := -O2 -mcx16

MODELS := protocol protocol_keys pipeline pipeline_reset

# The pipeline's clock always ticks, so its deadlock check looks for a state
# whose every step is idle.
DEADLOCK_protocol := stuck
DEADLOCK_protocol_keys := stuck
DEADLOCK_pipeline := stuttering
DEADLOCK_pipeline_reset := stuttering

# Key rotation is checked on a shorter sequence space than the gap protocol,
# because the two together run far past five minutes.
KEYS_SIZE := -e 's/^  SEQS: 4; /  SEQS: 2; /' \
             -e 's/^  KEY_CHANNEL: 1; /  KEY_CHANNEL: 0; /' \
             -e 's/^  ROTATE_AT: 4; /  ROTATE_AT: 1; /' \
             -e 's/^  HOST_COMMANDS: 0; /  HOST_COMMANDS: 3; /'

# The pipeline model at its full size runs far past five minutes, so it is
# checked at two cut sizes: three sequences on channel 0 and two cells, once
# with the host flush and no session reset, once with the reset and no flush.
PIPE_SIZE := -e 's/^  SEQS: 4; /  SEQS: 3; /' -e 's/^  CELLS: 3; /  CELLS: 2; /'
PLAIN_SIZE := $(PIPE_SIZE) -e 's/^  RESTARTS: 1; /  RESTARTS: 0; /' \
              -e 's/^  MARKERS: 4; /  MARKERS: 1; /' \
              -e 's/^  MARKER_RESERVE: 3; /  MARKER_RESERVE: 1; /' -e '/-- reset$$/d'
RESET_SIZE := $(PIPE_SIZE) -e 's/^  FLUSHES: 1; /  FLUSHES: 0; /' -e '/-- plain$$/d'

.PHONY: all clean $(MODELS:%=run-%)
.SECONDARY:

all: $(MODELS:%=run-%)

$(OUT):
	mkdir -p $@

$(OUT)/protocol.m: bfh_protocol.m | $(OUT)
	cp $< $@

$(OUT)/protocol_keys.m: bfh_protocol.m | $(OUT)
	sed $(KEYS_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 2|KEY_CHANNEL: 0|ROTATE_AT: 1|HOST_COMMANDS: 3); ' $@.tmp) -eq 4
	mv $@.tmp $@

$(OUT)/pipeline.m: bfh_pipeline.m | $(OUT)
	sed $(PLAIN_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 3|CELLS: 2|RESTARTS: 0|MARKERS: 1|MARKER_RESERVE: 1); ' $@.tmp) -eq 5
	mv $@.tmp $@

$(OUT)/pipeline_reset.m: bfh_pipeline.m | $(OUT)
	sed $(RESET_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 3|CELLS: 2|FLUSHES: 0); ' $@.tmp) -eq 3
	mv $@.tmp $@

$(OUT)/%.c: $(OUT)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --deadlock-detection $(DEADLOCK_$*) --output $@ $<

$(OUT)/%: $(OUT)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run passes only when the verifier exits 0 and reports no error. A run cut
# short by the timeout fails.
$(MODELS:%=run-%): run-%: $(OUT)/%
	@echo "model $*"
	@timeout $(TIMEOUT) $< > $(OUT)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(OUT)/$*.log; then \
	  grep -v "states explored in" $(OUT)/$*.log | tail -n 80; \
	  echo "FAIL model $* (exit $$rc)"; exit 1; fi
	@grep -E "cover .* hit|states, .* rules fired" $(OUT)/$*.log
	@echo "PASS model $*"

clean:
	rm -rf $(OUT)
