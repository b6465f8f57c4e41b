BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIMEOUT ?= 900

OUT := $(abspath $(BUILD))
RUMUR_FLAGS := --threads $(THREADS) --pack-state off --set-capacity 268435456
MODEL_CFLAGS := -O2 -mcx16

MODELS := protocol protocol_keys pipeline pipeline_reset pipeline_park pipeline_short

# The pipeline's clock always ticks, so its deadlock check looks for a state
# whose every step is idle.
DEADLOCK_protocol := stuck
DEADLOCK_protocol_keys := stuck
DEADLOCK_pipeline := stuttering
DEADLOCK_pipeline_reset := stuttering
DEADLOCK_pipeline_park := stuttering
DEADLOCK_pipeline_short := stuttering

# The gap protocol makes one request per gap, because a retry on top of the
# frame's range read runs past five minutes. Key rotation is checked on a
# shorter sequence space, with the retry, because the two together run far
# past five minutes.
PROTO_SIZE := -e 's/^  RETRIES: 1; /  RETRIES: 0; /'
KEYS_SIZE := -e 's/^  SEQS: 4; /  SEQS: 2; /' \
             -e 's/^  KEY_CHANNEL: 1; /  KEY_CHANNEL: 0; /' \
             -e 's/^  ROTATE_AT: 4; /  ROTATE_AT: 1; /' \
             -e 's/^  HOST_COMMANDS: 0; /  HOST_COMMANDS: 3; /'

# The pipeline model at its full size runs far past five minutes, so it is
# checked at four cut sizes: two release streams with neither flush nor
# session reset, the session reset on channel 0 at two sequences, a third
# cell with the flush on channel 0 for the park's collisions, and a third
# cell with a session reset of channel 1 at one sequence, whose release is
# long enough for a short step of channel 0 to wait on the park's source.
# Each run keeps the covers that name it.
keep_covers = -e '/-- runs:/{/ $(1)\( \|$$\)/!d;}'

PLAIN_SIZE := -e 's/^  SEQS: 4; /  SEQS: 3; /' -e 's/^  CELLS: 3; /  CELLS: 2; /' \
              -e 's/^  RESTARTS: 1; /  RESTARTS: 0; /' \
              -e 's/^  FLUSHES: 1; /  FLUSHES: 0; /' \
              -e 's/^  STREAMS: 3; /  STREAMS: 2; /' $(call keep_covers,plain)
RESET_SIZE := -e 's/^  SEQS: 4; /  SEQS: 2; /' -e 's/^  CELLS: 3; /  CELLS: 2; /' \
              -e 's/^  FLUSHES: 1; /  FLUSHES: 0; /' \
              -e 's/^  STREAMS: 3; /  STREAMS: 1; /' \
              -e 's/^  MARKERS: 4; /  MARKERS: 2; /' \
              -e 's/^  MARKER_RESERVE: 3; /  MARKER_RESERVE: 2; /' $(call keep_covers,reset)
PARK_SIZE := -e 's/^  SEQS: 4; /  SEQS: 3; /' -e 's/^  RESTARTS: 1; /  RESTARTS: 0; /' \
             -e 's/^  FLUSH_CHANNEL: 1; /  FLUSH_CHANNEL: 0; /' \
             -e 's/^  STREAMS: 3; /  STREAMS: 1; /' $(call keep_covers,park)
SHORT_SIZE := -e 's/^  SEQS: 4; /  SEQS: 3; /' -e 's/^  SEQS_OTHER: 2; /  SEQS_OTHER: 1; /' \
              -e 's/^  FLUSHES: 1; /  FLUSHES: 0; /' \
              -e 's/^  RESTART_CHANNEL: 0; /  RESTART_CHANNEL: 1; /' \
              -e 's/^  STREAMS: 3; /  STREAMS: 1; /' $(call keep_covers,short)

.PHONY: all clean $(MODELS:%=run-%)
.SECONDARY:

all: $(MODELS:%=run-%)

$(OUT):
	mkdir -p $@

$(OUT)/protocol.m: bfh_protocol.m | $(OUT)
	sed $(PROTO_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  RETRIES: 0; ' $@.tmp) -eq 1
	mv $@.tmp $@

$(OUT)/protocol_keys.m: bfh_protocol.m | $(OUT)
	sed $(KEYS_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 2|KEY_CHANNEL: 0|ROTATE_AT: 1|HOST_COMMANDS: 3); ' $@.tmp) -eq 4
	mv $@.tmp $@

$(OUT)/pipeline.m: bfh_pipeline.m | $(OUT)
	sed $(PLAIN_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 3|CELLS: 2|RESTARTS: 0|FLUSHES: 0|STREAMS: 2); ' $@.tmp) -eq 5
	mv $@.tmp $@

$(OUT)/pipeline_reset.m: bfh_pipeline.m | $(OUT)
	sed $(RESET_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 2|CELLS: 2|FLUSHES: 0|STREAMS: 1|MARKERS: 2|MARKER_RESERVE: 2); ' $@.tmp) -eq 6
	mv $@.tmp $@

$(OUT)/pipeline_park.m: bfh_pipeline.m | $(OUT)
	sed $(PARK_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 3|RESTARTS: 0|FLUSH_CHANNEL: 0|STREAMS: 1); ' $@.tmp) -eq 4
	mv $@.tmp $@

$(OUT)/pipeline_short.m: bfh_pipeline.m | $(OUT)
	sed $(SHORT_SIZE) $< > $@.tmp
	test $$(grep -c -E '^  (SEQS: 3|SEQS_OTHER: 1|FLUSHES: 0|RESTART_CHANNEL: 1|STREAMS: 1); ' $@.tmp) -eq 5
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
