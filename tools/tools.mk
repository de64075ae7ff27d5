# Tool commands

# Simulator: the test runner fills in {files} {top} {seed} {args} {dir}
SIM_THREADS ?= 1
SIM_CMD = poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
  --timescale 1ns/1ps -f {files} --top {top} --seed {seed} {args}

# Synthesis lint: refuses latches, loops, undriven and multiply driven nets
ELAB_OPTS ?=
ELAB = gatesyn lint --top $(1) --rules chip --no-latches $(ELAB_OPTS) -f $(2)

# Programs and version lines
TOOL_PROGRAMS = poppy gatesyn
TOOL_VERSIONS = poppy --version && gatesyn --version
