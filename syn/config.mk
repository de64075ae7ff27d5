# Texoma-DFA layout on ASAP7

# The Makefile gives LAYOUT_UNIT (the reduced top, or one of its units),
# LAYOUT_NETLIST (its synthesized netlist) and WORK_HOME (its build folder).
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
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(LAYOUT_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(LAYOUT_BLOCK_LIBS_BC)

# Units laid out before their parent, which places them as blocks from their
# abstracts (the Makefile gives LAYOUT_BLOCKS). A block is laid out beside
# its parent, in a folder of its own. Each block has a timing model per
# corner, so they stay out of ADDITIONAL_LIBS.
LAYOUT_BLOCKS ?=
LAYOUT_BLOCK_HOME ?= $(abspath $(WORK_HOME)/../..)
layout_block_results = $(LAYOUT_BLOCK_HOME)/$(1)/flow/results/$(PLATFORM)/$(1)/base
LAYOUT_BLOCK_LIBS_WC = $(foreach b,$(LAYOUT_BLOCKS),$(call layout_block_results,$(b))/$(b)_WC.lib)
LAYOUT_BLOCK_LIBS_BC = $(foreach b,$(LAYOUT_BLOCKS),$(call layout_block_results,$(b))/$(b)_BC.lib)
ifneq ($(LAYOUT_BLOCKS),)
export LAYOUT_BLOCKS
export MACRO_PLACEMENT_TCL = $(LAYOUT_ROOT)/syn/layout_blocks.tcl
export ADDITIONAL_LEFS += $(foreach b,$(LAYOUT_BLOCKS),$(call layout_block_results,$(b))/$(b).lef)
export ADDITIONAL_GDS = $(foreach b,$(LAYOUT_BLOCKS),$(call layout_block_results,$(b))/6_final.gds)
export PDN_TCL = $(LAYOUT_ROOT)/syn/layout_pdn.tcl
export IO_PLACER_V = M5
endif

# A block leaves M7 to its parent, whose power straps cross it there
ifneq ($(filter $(LAYOUT_UNIT),$(LAYOUT_BLOCK_UNITS)),)
export MAX_ROUTING_LAYER = M6
export IO_PLACER_V = M5
endif

# An L2 bank takes its memory pins on the edge that faces the die edge of the
# L2 and every other pin on the edge that faces the L2's channel. Even banks
# stand below the channel, odd banks above it.
LAYOUT_L2_BANKS = $(addprefix txd_l2_bank_,0 1 2 3 4 5 6 7)
ifneq ($(filter $(LAYOUT_UNIT),$(LAYOUT_L2_BANKS)),)
export IO_CONSTRAINTS = $(LAYOUT_ROOT)/syn/layout_bank_pins.tcl
export LAYOUT_BANK_OUTER_EDGE = $(if $(filter %0 %2 %4 %6,$(LAYOUT_UNIT)),bottom,top)
endif

# Repair setup of each L2 bank to 1,100 ps above zero. In the L2 the bank's
# clock pin is some 400 ps late, its ports reach the L2's ports across the
# die, and its inputs from the L2's ports carry chains of hold buffers, so
# the paths between the bank's ports and its registers, and those through
# the bank from port to port, need that much of the period left over.
$(foreach bank,$(LAYOUT_L2_BANKS),$(eval LAYOUT_SETUP_MARGIN_$(bank) = 1100))

# The L2 places its banks in two rows of four with a channel of about 160 um
# between them for its queues and crossbar (syn/layout_l2_banks.tcl). The die
# is sized for banks of 175 um square. The channel must carry the response
# buses of all eight banks to the crossbar on M2 to M6, so the L2's own cells
# are spread thinner than elsewhere.
ifeq ($(LAYOUT_UNIT),txd_l2)
export MACRO_PLACEMENT_TCL = $(LAYOUT_ROOT)/syn/layout_l2_banks.tcl
export CORE_UTILIZATION =
export DIE_AREA = 0 0 806 560
export CORE_AREA = 2 2 804 558
export PLACE_DENSITY = 0.35

# Put the request credits beside their banks and the shared pins in the
# middle of the die edges (syn/layout_l2_pins.tcl)
export IO_CONSTRAINTS = $(LAYOUT_ROOT)/syn/layout_l2_pins.tcl

# Balance the bank clock pins with the L2's own registers, within 100 ps.
# Left to itself the tree delays the L2's registers by the bank's own tree
# and spends skew on late inputs, which left the request queues 700 ps
# behind the clock port and gave their inputs hold chains that broke setup.
export CTS_ARGS = -no_insertion_delay -max_skew 100

# Let hold repair add up to 70% of the cells as buffers
# (syn/layout_l2_hold.tcl)
export LAYOUT_HOLD_BUFFER_PERCENT = 70
export POST_CTS_TCL = $(LAYOUT_ROOT)/syn/layout_l2_hold.tcl
endif

# The whole top is lightened to fit the memory of one machine. LAYOUT_LIGHT=1
# gives a unit the same settings.
LAYOUT_LIGHT ?= $(if $(filter txd_inline_top,$(LAYOUT_UNIT)),1,0)
ifeq ($(LAYOUT_LIGHT),1)

# Read the netlist flat. The macro placer forms its own clusters, and the
# hierarchical database costs memory in every stage.
export OPENROAD_HIERARCHICAL = 0

# Remove the synthesis buffers at the floorplan instead of repairing timing
# there, because that repair passed 8 GB. Placement repairs the design again.
export REMOVE_ABC_BUFFERS = 1

# Skip the timing reports between stages, each of which times the whole
# design at both corners
export SKIP_REPORT_METRICS = 1

# Place by wire length and density alone, and legalize without the
# optimization pass after it
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export ENABLE_DPO = 0

# Leave timing repair out of the clock tree and global route stages too, so
# that a first whole layout runs through and shows its own timing
export SKIP_CTS_REPAIR_TIMING = 1
export SKIP_INCREMENTAL_REPAIR = 1
endif

# The whole top once more with the remedies that its global route named,
# which the lightened run did not try: routability-driven global placement,
# a lower utilization and placement density, wider macro halos, and timing
# repair back in the clock tree and global route stages
ifeq ($(LAYOUT_ROUTABLE),1)
export GPL_ROUTABILITY_DRIVEN = 1
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 6 6
export SKIP_CTS_REPAIR_TIMING = 0
export SKIP_INCREMENTAL_REPAIR = 0
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Units have thousands of ports, so pins take every track of two layer pairs
export IO_PLACER_H = M4 M6
export IO_PLACER_V ?= M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold with a margin of 10 ps
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= $(or $(LAYOUT_SETUP_MARGIN_$(LAYOUT_UNIT)),0)

# Repair setup of the match unit to 50 ps above zero. Its long paths from
# the L2 response lose some 15 ps between the global route estimate and the
# routed wires.
LAYOUT_SETUP_MARGIN_txd_match = 50

# Every pin of the operand collector on its right side, to face the pipeline
# in the cluster. The pins are constrained at the floorplan, so that the macro
# placer keeps that side clear.
ifeq ($(LAYOUT_UNIT),txd_opcoll)
export IO_CONSTRAINTS = $(LAYOUT_ROOT)/syn/layout_pins_opcoll.tcl
endif

# Per-corner slacks and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/layout_checks.tcl

export NUM_CORES ?= 4
