# Tool commands

# Simulator: the test runner fills in {files} {top} {seed} {args} {dir}
SIM_THREADS ?= 1
SIM_CMD = poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
  --timescale 1ns/1ps -f {files} --top {top} --seed {seed} {args}

# Each run gets its cache folder from the test runner ({cache}). Poppy
# rewrites a cached image and its .link file in place on every run, so the
# runner never gives one folder to two runs at once. The mutants build copies
# of their own, so they compile afresh.

# Clear the slow mark of the image before a test. On a crowded machine, Poppy
# now and then writes <key>.slow beside an image and drops its .link file, and
# every later run of that image then keeps no link and stays in its slowest
# form, three to five times the CPU time of a linked run.
SIM_TEST_CMD = sh -c "for mark in {cache}/*.slow; do \
  test -e \"$$mark\" || continue; rm -f \"$$mark\"; echo \"simulator cache: cleared $$mark\"; done; \
  exec \"$$@\"" sim $(SIM_CMD) --cache {cache}

# Synthesis lint: refuses latches, loops, undriven and multiply driven nets
ELAB_OPTS ?=
ELAB = gatesyn lint --top $(1) --rules chip --no-latches $(ELAB_OPTS) -f $(2)

# Programs and version lines
TOOL_PROGRAMS = poppy gatesyn
TOOL_VERSIONS = poppy --version && gatesyn --version

# Synthesis at the slow corner of the ASAP7 platform
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS ?= 4

# Parameters of the top, NAME=VALUE, for synthesis and its reference
SYNTH_PARAMETERS ?=

# Effort of the build, from 0 to 4 (empty for the tool's default)
SYNTH_EFFORT ?=

# Time the borders of the kept units over the whole netlist (0 to leave out)
SYNTH_BORDERS ?= 1

# Name each black box that takes parameters by their values (1), as
# module__hash, for a unit whose boxes are built once for each set
SYNTH_BOXES_BY_PARAMETERS ?= 0

SYNTH_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYNTH_MACROS = $(sort $(basename $(notdir $(wildcard rtl/lib/macros/*.sv))))
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(SYNTH_MACROS)))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Every macro model needs the platform's Liberty and LEF views, or synthesis
# would build the model itself
SYNTH_MACROS_MISSING = $(strip $(foreach m,$(SYNTH_MACROS),$(if $(and $(wildcard $(SYNTH_LIB_DIR)/$(m).lib),$(wildcard $(PLATFORM_DIR)/lef/$(m).lef)),,$(m))))

# RAM wrappers move every array over 4,096 bits into macros. The limit here
# is higher because FIFOs of a few wide words (the L2 response queue, the
# egress output queue, the lookaside descriptor queue of 10,560 bits) stay in
# flops, where a macro would waste its depth.
SYNTH_MEMORY_MAX_BITS ?= 16384

# Synthesis of top $(1) from file list $(2) into folder $(3), keeping the
# modules of $(4) whole
SYNTH = test -z '$(SYNTH_MACROS_MISSING)' \
  || { echo "synth: no Liberty or LEF view in $(PLATFORM_DIR) of $(SYNTH_MACROS_MISSING)"; exit 1; }; \
  SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' \
  SYNTH_SDC='$(SYNTH_SDC)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_KEEP='$(4)' SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
  SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) SYNTH_DEFINES='$(SYNTH_DEFINES)' \
  SYNTH_PARAMETERS='$(SYNTH_PARAMETERS)' SYNTH_BORDERS=$(SYNTH_BORDERS) \
  SYNTH_BOXES_BY_PARAMETERS=$(SYNTH_BOXES_BY_PARAMETERS) \
  gatesyn tools/synth.tcl $(1) $(2) $(3) > $(3).log 2>&1 \
  || { tail -n 30 $(3).log; exit 1; }

# Name that synthesis gave a black box of module $(2) with parameters $(3)
# (NAME=VALUE) under SYNTH_BOXES_BY_PARAMETERS, from its log $(1)
BOX_NAME = $(PYTHON) tools/box_name.py --log $(1) --module $(2) $(3)

# Summary by unit of top $(1) from reports in $(2), for units $(3), made by
# target $(4), into file $(5)
SYNTH_SUMMARY = $(PYTHON) tools/synth_summary.py --top $(1) --reports $(2) --log $(2).log $(if $(wildcard $(5)),--before $(5)) \
  --units '$(3)' --target '$(4)' -o $(5)

# Layout by the stock OpenROAD flow, with the router's own program in place of
# openroad. Unit $(1) from netlist $(2) into folder $(3), up to flow target $(4),
# logged to $(5) (folder $(3).log by default), with the laid-out units of $(6)
# placed as blocks.
LAYOUT_EXE ?= /usr/local/bin/laypnr
LAYOUT_TARGET ?= finish
LAYOUT = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(LAYOUT_EXE) \
  LAYOUT_UNIT=$(1) LAYOUT_NETLIST=$(abspath $(2)) WORK_HOME=$(abspath $(3)) LAYOUT_BLOCKS='$(6)' \
  $(or $(4),$(LAYOUT_TARGET)) > $(or $(5),$(3).log) 2>&1 || { tail -n 40 $(or $(5),$(3).log); exit 1; }

# Equivalence of netlist $(3) of top $(1) with its RTL from file list $(2),
# checked in folder $(4), with the synthesis stages of $(5) as hints.
# EQUIV_OPEN_X=1 lets the netlist take any value where the RTL leaves one
# open (x).
EQUIV_WALL_S ?= 1800
EQUIV_THREADS ?= 4
EQUIV_RSS_GB ?= 8
EQUIV_OPEN_X ?= 0
EQUIV = EQCHECK_WALL_S=$(EQUIV_WALL_S) EQCHECK_THREADS=$(EQUIV_THREADS) EQCHECK_RSS_GB=$(EQUIV_RSS_GB) \
  EQCHECK_HINTS=$(5) EQCHECK_PARAMETERS='$(SYNTH_PARAMETERS)' EQCHECK_OPEN_X=$(EQUIV_OPEN_X) \
  EQCHECK_BOXES_BY_PARAMETERS=$(SYNTH_BOXES_BY_PARAMETERS) \
  tools/eqcheck.sh $(1) $(2) $(3) $(4) $(SYNTH_LIBS)

# Equivalence as above, with the modules of $(6) left as black boxes
EQUIV_BOXED = EQCHECK_BLACKBOX='$(6)' $(EQUIV)

# Gate-level runs start from unknown values and leave out the cells' delays
GATE_SIM_CMD = $(SIM_TEST_CMD) -nospecify

# Synthesis as above, with the modules of $(5) left as black boxes
SYNTH_BOXED = export SYNTH_BLACKBOX='$(5)'; $(SYNTH)

# Synthesis as above, keeping its stages in folder $(5) for the equivalence check
SYNTH_STAGED = export SYNTH_STAGES=$(5); $(SYNTH)

# The same, with the modules of $(6) left as black boxes
SYNTH_STAGED_BOXED = export SYNTH_STAGES=$(5) SYNTH_BLACKBOX='$(6)'; $(SYNTH)
