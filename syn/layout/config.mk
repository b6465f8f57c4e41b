# Stock flow settings of one layout run. The make include that starts the flow
# sets PNR_NAME, PNR_TOP, PNR_NETLIST and PNR_MACROS for each run.
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/../bfh.sdc

# CORNERS
# The flow reads the slow corner's libraries. From placement on, a hook gives
# each corner a mode and a scene of its own (corner_modes.tcl), so that the
# port delays follow the clock tree at that corner, and repair and the final
# report time both. CORNERS stays unset because the flow would put both
# corners in one mode.
export CORNER = WC
export CORNER_MODES = WC BC
export WC_MODE_CELL_LIBS = $(WC_NLDM_LIB_FILES)
export BC_MODE_CELL_LIBS = $(BC_NLDM_LIB_FILES)
export MODE_MACRO_LIBS = $(ADDITIONAL_LIBS)
CORNER_MODES_TCL = $(LAYOUT_DIR)/corner_modes.tcl
export PRE_GLOBAL_PLACE_TCL = $(CORNER_MODES_TCL)
export PRE_RESIZE_TCL = $(CORNER_MODES_TCL)
export PRE_DETAIL_PLACE_TCL = $(CORNER_MODES_TCL)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(CORNER_MODES_TCL)
export PRE_CTS_TCL = $(CORNER_MODES_TCL)
export PRE_GLOBAL_ROUTE_TCL = $(CORNER_MODES_TCL)
export PRE_DETAIL_ROUTE_TCL = $(CORNER_MODES_TCL)
export PRE_FILLCELL_TCL = $(CORNER_MODES_TCL)
export PRE_FINAL_REPORT_TCL = $(CORNER_MODES_TCL)

# MACROS
# The RAM macros have one Liberty file, used at both corners, and the layout
# reads the platform's own abstracts. The macros bring their pins out on one
# edge of M4, and in fakeregfile_128x64 and fakeram7_2048x39 the M4 power
# stripes begin 0.048 um from that edge, beside and in line with the pins.
# After macro placement each macro moves off the M5 tracks (macro_pins.tcl),
# and the macros keep a 20 um halo, twice the platform's, to give the router
# room at their pins. Without these the router left several hundred spacing
# faults and shorts at those pins.
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 20 20
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_pins.tcl
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# The macros of the reduced reorder fill about 40 % of a core at 45 %
# utilization. Their halos did not fit there, and the placer narrowed them
# until the pin edges of some register files faced a neighbouring macro
# 0.2 um away.
ifeq ($(PNR_NAME),bfh_reorder)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# PINS
# The units have several thousand port bits, so pins take every track on two
# layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# REPAIR
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0

# REPORTS
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/figures.tcl
