# Tool commands of the flow. The Makefile names steps, this file names tools.

# Simulation: $(call sim_run,FILELIST,TOP,SEED,OUTDIR,DUT_MODULE)
# Every register of DUT_MODULE starts from a random value drawn from SEED.
SIM ?= poppy
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) \
	--two-state=random:$(3) --two-state-module $(5) +outdir=$(4)

# Elaboration check: no latch, loop, undriven or multiply driven net
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1)
