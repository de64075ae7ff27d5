# Texoma-DFA layout on ASAP7

# The Makefile gives LAYOUT_UNIT (the module laid out), LAYOUT_NETLIST (its
# synthesized netlist) and WORK_HOME (its build folder).
LAYOUT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_ROOT)/syn/txd.sdc

# RAM macros, from the platform
LAYOUT_MACROS = $(sort $(basename $(notdir $(wildcard $(LAYOUT_ROOT)/rtl/lib/macros/*.sv))))
export ADDITIONAL_LEFS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners. The macros have one view, used at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Units have thousands of ports, so pins take every track of two layer pairs
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold with a margin of 10 ps
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# Per-corner slacks and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/layout_checks.tcl

export NUM_CORES ?= 4
