# Texoma-DFA build and checks

include tools/tools.mk

# Shipped builds and their file lists
TOPS ?= txd_inline_top
FLIST_txd_inline_top ?= rtl/txd_inline.f
FLIST_txd_lookaside_top ?= rtl/txd_lookaside.f

PYTHON ?= python3
J ?= 4
ONLY ?=
TEST_TIMEOUT ?= 600
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
BUILD := build

.PHONY: ci lint test elab model tools clean cases selftest

ci: lint test elab

# Lint each shipped build
lint: $(addprefix lint-,$(TOPS))
lint-%:
	@test -f "$(FLIST_$*)" || { echo "missing file list for $*: '$(FLIST_$*)'"; exit 1; }
	verilator --lint-only -Wall --top-module $* rtl/lint/verilator.vlt -f $(FLIST_$*)
	slang -q -Werror --top $* -f $(FLIST_$*)

# Generate the test cases from their descriptions
CASES := $(patsubst dv/tests/cases/%.json,%,$(wildcard dv/tests/cases/*.json))
CASE_DEPS := dv/tests/dfa_build.py rtl/pkg/txd_regs_pkg.sv
cases: $(foreach c,$(CASES),$(BUILD)/cases/$(c)/mem.txt)
$(BUILD)/cases/%/mem.txt: dv/tests/cases/%.json $(CASE_DEPS)
	$(PYTHON) dv/tests/dfa_build.py $< $(BUILD)/cases/$*

# Check the table builder against Python's re
selftest:
	$(PYTHON) dv/tests/dfa_build.py --selftest

# Run unit and top-level tests
test: selftest
	$(MAKE) --no-print-directory -j $(J) cases
	$(PYTHON) dv/run_tests.py -j $(J) --timeout $(TEST_TIMEOUT) \
	  --sim '$(SIM_CMD)' $(if $(ONLY),--only $(ONLY))

# Check each shipped build for latches, loops and bad drivers
elab: $(addprefix elab-,$(TOPS))
elab-%:
	@test -f "$(FLIST_$*)" || { echo "missing file list for $*: '$(FLIST_$*)'"; exit 1; }
	$(call ELAB,$*,$(FLIST_$*))

# Model-check every protocol model
MODELS := $(wildcard model/*.m)
model: $(patsubst model/%.m,model-%,$(MODELS))
	$(if $(MODELS),,$(error no model in model/))
model-%: model/%.m
	@command -v rumur >/dev/null || { echo "rumur not found: install it (apt-get install rumur)"; exit 1; }
	mkdir -p $(BUILD)/model
	rumur --threads $(MODEL_THREADS) --output $(BUILD)/model/$*.c $<
	cc -O2 -mcx16 -pthread -o $(BUILD)/model/$* $(BUILD)/model/$*.c
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$*

# Check and show the tools
tools:
	@for t in verilator slang $(PYTHON) $(TOOL_PROGRAMS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
	verilator --version
	slang --version
	$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/model $(BUILD)/cases
