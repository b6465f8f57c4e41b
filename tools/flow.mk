# Tool commands of the flow. The Makefile names steps, this file names tools.

# Simulation: $(call sim_run,FILELIST,TOP,SEED,OUTDIR,DUT_MODULE)
# Every register of DUT_MODULE starts from a random value drawn from SEED.
# PLUSARGS is added to every run, for example PLUSARGS=+copies.
SIM ?= poppy
PLUSARGS ?=
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) \
	--two-state=random:$(3) --two-state-module $(5) +outdir=$(4) $(PLUSARGS)

# Elaboration check: no latch, loop, undriven or multiply driven net
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1)

# Simulation of a netlist: $(call gate_sim_run,FILELIST,TOP,SEED,OUTDIR,NETLIST)
# The platform's cell models run without their specify blocks, in four states
# from unknown values.
GATE_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS = $(sort $(wildcard $(GATE_MODEL_DIR)/*_RVT_*.v)) $(GATE_MODEL_DIR)/empty.v
gate_sim_run = $(SIM) sim $(GATE_MODELS) $(5) -f $(1) --top $(2) --seed $(3) \
	-nospecify +outdir=$(4)
