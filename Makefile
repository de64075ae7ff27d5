# Texoma-DFA build and checks

include tools/tools.mk

# Shipped builds and their file lists
TOPS ?= txd_inline_top txd_lookaside_top
FLIST_txd_inline_top ?= rtl/txd_inline.f
FLIST_txd_lookaside_top ?= rtl/txd_lookaside.f

PYTHON ?= python3
J ?= $(shell nproc)
ONLY ?=
TEST_TIMEOUT ?= 900
MUTANT_TIMEOUT ?= 900
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
COVERAGE_J ?= $(J)
COVERAGE_BUILDS ?= 2
COVERAGE_BUILD_JOBS ?= 3
COVERAGE_OPT ?= -O1
COVERAGE_TIMEOUT ?= 7200
COVERAGE_KEEP ?=
BUILD := build

.PHONY: ci ci-tests lint test elab model formal formal-ci mutants mutants-ci coverage coverage-ci \
  tools clean cases selftest synth pnr pnr-units pnr-whole pnr-macro-check gate gate-sim gate-equiv

# CI runs in three phases, because a simulator run takes about 1.3 cores and
# every run slows down several times on an overloaded machine. The test cases
# are made first. Lint, elaboration, the CI proofs and the coverage runs then go
# side by side, the tests follow on CI_J runs at a time, and the mutants come
# last, taking each test's result without a fault from the test run.
CI_J ?= 6
CI_COVERAGE_J ?= 6
CI_TEST_TIMEOUT ?= 1800
ci:
	@rc=0; $(MAKE) --no-print-directory -j $(J) cases || rc=1; \
	$(MAKE) --no-print-directory -k -j 8 lint elab formal-ci coverage-ci \
	  COVERAGE_J=$(CI_COVERAGE_J) COVERAGE_BUILDS=2 || rc=1; \
	$(MAKE) --no-print-directory ci-tests J=$(CI_J) TEST_TIMEOUT=$(CI_TEST_TIMEOUT) \
	  MUTANT_TIMEOUT=$(CI_TEST_TIMEOUT) || rc=1; \
	exit $$rc

ci-tests:
	@rc=0; $(MAKE) --no-print-directory test TEST_DROP_CACHE=1 || rc=1; \
	$(MAKE) --no-print-directory mutants-ci MUTANT_BASELINE=$(BUILD)/test || rc=1; \
	exit $$rc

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
	$(PYTHON) dv/run_tests.py -j $(J) --timeout $(TEST_TIMEOUT) $(if $(TEST_DROP_CACHE),--drop-cache) \
	  --sim '$(SIM_TEST_CMD)' $(if $(ONLY),--only $(ONLY))

# Measure line, branch and cover-point coverage of the RTL in Verilator, with
# COVERAGE_J cores for the builds and runs together. COVERAGE_KEEP=1 keeps the
# passing runs of a stopped call. In CI a missed figure passes only while
# coverage is listed in dv/known_failing.list.
coverage coverage-ci:
	$(MAKE) --no-print-directory -j $(J) cases
	$(PYTHON) dv/coverage/run.py -j $(COVERAGE_J) --builds $(COVERAGE_BUILDS) \
	  --build-jobs $(COVERAGE_BUILD_JOBS) --opt=$(COVERAGE_OPT) --timeout $(COVERAGE_TIMEOUT) $(if $(COVERAGE_KEEP),--keep) \
	  $(if $(filter coverage-ci,$@),--ci --tests dv/coverage/ci.list)

# Check each shipped build for latches, loops and bad drivers
elab: $(addprefix elab-,$(TOPS))
elab-%:
	@test -f "$(FLIST_$*)" || { echo "missing file list for $*: '$(FLIST_$*)'"; exit 1; }
	$(call ELAB,$*,$(FLIST_$*))

# Synthesize every shipped build that has a file list, at full size
SYNTH_TOPS = $(foreach t,$(TOPS),$(if $(wildcard $(FLIST_$(t))),$(t)))
SYNTH_SDC ?= syn/txd.sdc syn/txd_prelayout.sdc
SYNTH_UNITS ?= txd_ingress txd_payload_buf txd_fcm txd_cluster txd_opcoll txd_xpipe \
  txd_match txd_l2 txd_axi_master txd_ctrl
SYNTH_UNITS_txd_inline_top ?= $(SYNTH_UNITS) txd_egress_inline
SYNTH_UNITS_txd_lookaside_top ?= $(SYNTH_UNITS) txd_dma txd_egress_lookaside
synth: $(addprefix synth-,$(SYNTH_TOPS))
synth-%:
	@mkdir -p $(BUILD)/synth
	@echo "synth: $* from $(FLIST_$*), log in $(BUILD)/synth/$*.log"
	$(call SYNTH,$*,$(FLIST_$*),$(BUILD)/synth/$*,$(or $(SYNTH_UNITS_$*),$(SYNTH_UNITS)))
	$(call SYNTH_SUMMARY,$*,$(BUILD)/synth/$*,$(or $(SYNTH_UNITS_$*),$(SYNTH_UNITS)),make synth,syn/results_$*.txt)

# Synthesize one module of the inline build alone (make synth-unit-txd_l2),
# from the same constraints, where the whole does not finish. The cluster keeps
# its operand collectors and transition pipeline whole, as the tops do, and
# builds the pipeline apart as the tops build their four copies of it, so that
# the paths across its border are timed by shares of the period as in make synth.
SYNTH_UNIT_KEEP_txd_cluster ?= txd_opcoll txd_xpipe
SYNTH_UNIT_APART_txd_cluster ?= txd_xpipe
synth-unit-%:
	@mkdir -p $(BUILD)/synth/unit
	@echo "synth: $* alone, log in $(BUILD)/synth/unit/$*.log"
	export SYNTH_KEEP_APART='$(SYNTH_UNIT_APART_$*)'; $(call SYNTH,$*,$(FLIST_txd_inline_top),$(BUILD)/synth/unit/$*,$(SYNTH_UNIT_KEEP_$*))
	$(call SYNTH_SUMMARY,$*,$(BUILD)/synth/unit/$*,$(SYNTH_UNIT_KEEP_$*),make synth-unit-$*,$(BUILD)/synth/unit/$*.txt)

# Lay out the reduced builds (syn/layout.f, syn/layout_lookaside.f) unit by
# unit, because the whole block is past the size of one layout: each unit is
# synthesized alone, laid out by the stock flow on ASAP7 from syn/config.mk and
# syn/txd.sdc with the macros placed by the flow, its routed netlist proved
# equal to its RTL, and its figures checked (make pnr-txd_l2, or the steps
# pnr-synth-UNIT, pnr-layout-UNIT, pnr-equiv-UNIT and pnr-report-UNIT). The
# leaf units and blocks run first, longest first and PNR_J at a time, then the
# units split into blocks. A unit that misses fails the target, and the others still run.
PNR_FLIST ?= syn/layout.f
PNR_TOP ?= txd_inline_top
PNR := $(BUILD)/pnr
PNR_J ?= 2
PNR_UNITS ?= txd_xpipe txd_match txd_ctrl txd_fcm txd_payload_buf txd_ingress txd_axi_master \
  txd_egress_inline txd_opcoll $(PNR_BANK_PARTS) txd_dma txd_egress_lookaside txd_page_free \
  txd_cluster txd_l2
PNR_SPLIT = $(foreach u,$(PNR_UNITS),$(if $(PNR_BLOCKS_$(u)),$(u)))
pnr: pnr-units

# The L2 gives each bank its number (BANK), which its parity injection match
# and error reports hold, so the bank is built once for each number, as the
# part txd_l2_bank_B. The L2 is synthesized with its banks named by their
# parameters, as the reference of its equivalence check names them, and every
# netlist past synthesis then names bank B after its part. The checks take
# the names that synthesis wrote.
PNR_L2_BANKS ?= 0 1 2 3 4 5 6 7
PNR_BANK_PARTS = $(addprefix txd_l2_bank_,$(PNR_L2_BANKS))
PNR_BOX_PARTS_txd_l2 ?= $(PNR_BANK_PARTS)
$(foreach b,$(PNR_L2_BANKS),$(eval PNR_MODULE_txd_l2_bank_$(b) ?= txd_l2_bank)\
  $(eval PNR_PARAMETERS_txd_l2_bank_$(b) ?= $$(PNR_PARAMETERS_txd_l2_bank) BANK=$(b)))

# Module of a part, and of a list of parts
pnr_module = $(or $(PNR_MODULE_$(1)),$(1))
pnr_modules = $(sort $(foreach p,$(1),$(call pnr_module,$(p))))

# The units of the lookaside top alone come from its build. The early page
# free is only built there.
PNR_FLIST_LOOKASIDE ?= syn/layout_lookaside.f
PNR_FLIST_txd_dma ?= $(PNR_FLIST_LOOKASIDE)
PNR_FLIST_txd_egress_lookaside ?= $(PNR_FLIST_LOOKASIDE)
PNR_FLIST_txd_page_free ?= $(PNR_FLIST_LOOKASIDE)
pnr-units:
	@rc=0; $(MAKE) --no-print-directory -k -j $(PNR_J) \
	  $(addprefix pnr-,$(filter-out $(PNR_SPLIT),$(PNR_UNITS))) || rc=1; \
	$(MAKE) --no-print-directory -k -j $(PNR_J) PNR_BUILD_BLOCKS=0 $(addprefix pnr-,$(PNR_SPLIT)) || rc=1; \
	failed=; for u in $(PNR_UNITS); do test -f $(PNR)/$$u/passed || failed="$$failed $$u"; done; \
	echo "pnr: $(words $(PNR_UNITS)) units, failed:$${failed:- none}"; \
	test $$rc -eq 0 && test -z "$$failed"

# A unit past the size of one layout is split along its own hierarchy. Its
# blocks are laid out first as units of their own, and the unit is then
# synthesized with them as black boxes and places them like macros, from
# their abstracts (a LEF view and a timing model at each corner). The eight
# operand collectors of the cluster share one block.
PNR_BLOCKS_txd_cluster ?= txd_opcoll txd_xpipe
PNR_BLOCKS_txd_l2 ?= $(PNR_BANK_PARTS)
# A split unit lays out a block that has no abstract yet, unless make pnr has
# just tried that block (PNR_BUILD_BLOCKS=0).
PNR_BUILD_BLOCKS ?= 1
PNR_ALL_BLOCKS = $(sort $(foreach u,$(PNR_UNITS),$(PNR_BLOCKS_$(u))))
export LAYOUT_BLOCK_UNITS = $(PNR_ALL_BLOCKS)
pnr_abstract = $(PNR)/$(1)/flow/results/asap7/$(1)/base/$(1).lef

pnr-%:
	@rm -f $(PNR)/$*/passed
	@$(foreach b,$(PNR_BLOCKS_$*),test -f $(call pnr_abstract,$(b)) \
	  || { test $(PNR_BUILD_BLOCKS) = 1 && $(MAKE) --no-print-directory pnr-$(b); } \
	  || test -f $(call pnr_abstract,$(b)) || { echo "pnr: $*: no abstract of its block $(b)"; exit 1; };)
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*
	$(if $(filter $*,$(PNR_ALL_BLOCKS)),@$(MAKE) --no-print-directory pnr-abstract-$*)
	@$(MAKE) --no-print-directory pnr-equiv-$*
	@$(MAKE) --no-print-directory pnr-report-$*
	@touch $(PNR)/$*/passed

# Write the abstract of a block from its routed layout, whether or not the
# block meets its own checks, so that its parent shows its own figures
pnr-abstract-%:
	@echo "pnr: abstract of $*, log in $(PNR)/$*/abstract.log"
	$(call LAYOUT,$*,$(PNR)/$*/synth/netlist.v,$(PNR)/$*/flow,do-generate_abstract,$(PNR)/$*/abstract.log)

# Synthesis for layout at low effort, which takes a third less time. The
# layout times every path itself, so the border timing of kept units is left
# out.
PNR_SYNTH_EFFORT ?= low
pnr-synth-% $(PNR)/parts/%/netlist.v $(PNR)/glue/%/netlist.v: SYNTH_EFFORT = $(PNR_SYNTH_EFFORT)
pnr-synth-% $(PNR)/parts/%/netlist.v $(PNR)/glue/%/netlist.v: SYNTH_BORDERS = 0

# The whole top is synthesized in parts, because its flat build passed 8 GB:
# each unit alone, PNR_SYNTH_J at a time, the cluster around its operand
# collector and transition pipeline as black boxes, the L2 around its banks,
# and the top's glue around the units. The parts are joined into one netlist,
# which is laid out as one design. The one cluster and its pipeline take their
# default parameters, so the override of them is dropped from the joined
# netlist.
PNR_PARTS_txd_inline_top ?= txd_xpipe txd_l2 $(PNR_BANK_PARTS) txd_cluster txd_opcoll \
  txd_match txd_payload_buf txd_fcm txd_ingress txd_ctrl txd_axi_master txd_egress_inline
PNR_BOXES_txd_inline_top ?= txd_ingress txd_payload_buf txd_fcm txd_cluster txd_match txd_l2 \
  txd_axi_master txd_ctrl txd_egress_inline
PNR_BOXES_txd_cluster ?= txd_opcoll txd_xpipe
PNR_SYNTH_J ?= 1

# The L2 is built and checked around its banks, because the equivalence
# checker found no register pairing in the whole L2. The reduced build's three
# requesters take a port index of 2 bits.
PNR_BOXES_txd_l2 ?= txd_l2_bank
PNR_PARAMETERS_txd_l2_bank ?= PORT_W=2

# Rename, in a netlist past synthesis, the module of part $(1) to the part,
# and its boxes to the parts that stand for them, by the renaming $(2) that
# pnr_box_names writes. pnr_names_back gives the names of synthesis again.
pnr_names = $(if $(PNR_MODULE_$(1)),-e 's/^module $(PNR_MODULE_$(1))\b/module $(1)/') \
  $(if $(PNR_BOX_PARTS_$(1)),-f $(2))
pnr_names_back = $(if $(PNR_MODULE_$(1)),-e 's/^module $(1)\b/module $(PNR_MODULE_$(1))/') \
  $(if $(PNR_BOX_PARTS_$(1)),-f $(2).back)

# Write the renaming $(3) from the boxes that synthesis named by their
# parameters, in its log $(1), to the parts of $(2) built with the same
# parameters, and the renaming back to $(3).back
pnr_box_names = rm -f $(3).new $(3).back && \
  $(foreach p,$(2),name=$$($(call BOX_NAME,$(1),$(call pnr_module,$(p)),$(PNR_PARAMETERS_$(p)))) \
  && printf 's/^\\( *\\)%s /\\1%s /\n' $$name $(p) >> $(3).new \
  && printf 's/^\\( *\\)%s /\\1%s /\n' $(p) $$name >> $(3).back &&) \
  mv $(3).new $(3)

# Fail where netlist $(2) places no part of $(1), or a box of their module
# that no part stands for
pnr_boxes_placed = $(foreach p,$(1),grep -q '^ *$(p) ' $(2) \
  || { echo "pnr: $(2) places no $(p)"; exit 1; };) \
  $(foreach m,$(call pnr_modules,$(1)),! grep -n '^ *$(m)__' $(2) \
  || { echo "pnr: $(2) holds a box of $(m) that no part was built for"; exit 1; };)

pnr-synth-% pnr-equiv-%: SYNTH_PARAMETERS = $(PNR_PARAMETERS_$*)
pnr-synth-% pnr-equiv-%: SYNTH_BOXES_BY_PARAMETERS = $(if $(PNR_BOX_PARTS_$*),1,0)
pnr-synth-%:
	@mkdir -p $(PNR)/$*/synth
	$(if $(PNR_PARTS_$*),@$(MAKE) --no-print-directory pnr-join-$*,\
	  @echo "pnr: synthesis of $*, log in $(PNR)/$*/synth.log")
	$(if $(PNR_PARTS_$*),,$(call SYNTH_STAGED_BOXED,$(call pnr_module,$*),$(or $(PNR_FLIST_$*),$(PNR_FLIST)),$(PNR)/$*/synth,,$(PNR)/$*/stages,$(call pnr_modules,$(PNR_BLOCKS_$*))))
	$(if $(PNR_BOX_PARTS_$*),$(call pnr_box_names,$(PNR)/$*/synth.log,$(PNR_BOX_PARTS_$*),$(PNR)/$*/synth/boxes.sed))
	$(if $(PNR_BLOCKS_$*)$(PNR_MODULE_$*),$(PNR_DROP_PARAMETERS) $(call pnr_names,$*,$(PNR)/$*/synth/boxes.sed) -i $(PNR)/$*/synth/netlist.v)
	$(if $(PNR_BOX_PARTS_$*),$(call pnr_boxes_placed,$(PNR_BOX_PARTS_$*),$(PNR)/$*/synth/netlist.v))

$(PNR)/parts/%/netlist.v: SYNTH_PARAMETERS = $(PNR_PARAMETERS_$*)
$(PNR)/parts/%/netlist.v: SYNTH_BOXES_BY_PARAMETERS = $(if $(PNR_BOX_PARTS_$*),1,0)
$(PNR)/parts/%/netlist.v:
	@mkdir -p $(PNR)/parts
	@echo "pnr: synthesis of $* alone, log in $(PNR)/parts/$*.log"
	$(call SYNTH_STAGED_BOXED,$(call pnr_module,$*),$(PNR_FLIST),$(PNR)/parts/$*,,$(PNR)/parts/$*.stages,$(PNR_BOXES_$*))

$(PNR)/parts/%/boxes.sed: $(PNR)/parts/%/netlist.v
	$(call pnr_box_names,$(PNR)/parts/$*.log,$(PNR_BOX_PARTS_$*),$@)

# Keep the parts when a check builds them
.PRECIOUS: $(PNR)/parts/%/netlist.v $(PNR)/parts/%/boxes.sed $(PNR)/glue/%/netlist.v

$(PNR)/glue/%/netlist.v:
	@mkdir -p $(PNR)/glue
	@echo "pnr: synthesis of the glue of $*, log in $(PNR)/glue/$*.log"
	$(call SYNTH_BOXED,$*,$(PNR_FLIST),$(PNR)/glue/$*,,$(PNR_BOXES_$*))

PNR_DROP_PARAMETERS = sed -e 's/^\( *txd_\(cluster\|xpipe\)\) \#(.*) /\1 /'

pnr-join-%:
	@$(MAKE) --no-print-directory -j $(PNR_SYNTH_J) \
	  $(foreach u,$(PNR_PARTS_$*),$(PNR)/parts/$(u)/netlist.v $(if $(PNR_BOX_PARTS_$(u)),$(PNR)/parts/$(u)/boxes.sed)) \
	  $(PNR)/glue/$*/netlist.v
	{ $(PNR_DROP_PARAMETERS) $(PNR)/glue/$*/netlist.v && \
	  $(foreach u,$(PNR_PARTS_$*),$(PNR_DROP_PARAMETERS) $(call pnr_names,$(u),$(PNR)/parts/$(u)/boxes.sed) \
	    $(PNR)/parts/$(u)/netlist.v &&) true; } > $(PNR)/$*/synth/netlist.v.new
	$(call pnr_boxes_placed,$(foreach u,$(PNR_PARTS_$*),$(PNR_BOX_PARTS_$(u))),$(PNR)/$*/synth/netlist.v.new)
	mv $(PNR)/$*/synth/netlist.v.new $(PNR)/$*/synth/netlist.v
	@echo "pnr: $(PNR)/$*/synth/netlist.v joined from $(words $(PNR_PARTS_$*)) parts and the glue"

pnr-layout-%:
	@echo "pnr: layout of $*, log in $(PNR)/$*/flow.log"
	$(call LAYOUT,$*,$(PNR)/$*/synth/netlist.v,$(PNR)/$*/flow,,,$(PNR_BLOCKS_$*))

# A renamed part or box is checked by the name that synthesis gave it
pnr_routed = $(PNR)/$(1)/flow/results/asap7/$(1)/base/6_final.v
pnr-equiv-%:
	$(if $(PNR_MODULE_$*)$(PNR_BOX_PARTS_$*),@mkdir -p $(PNR)/$*/equiv)
	$(if $(PNR_MODULE_$*)$(PNR_BOX_PARTS_$*),sed $(call pnr_names_back,$*,$(PNR)/$*/synth/boxes.sed) \
	  $(call pnr_routed,$*) > $(PNR)/$*/equiv/routed.v)
	$(call EQUIV_BOXED,$(call pnr_module,$*),$(or $(PNR_FLIST_$*),$(PNR_FLIST)),$(if $(PNR_MODULE_$*)$(PNR_BOX_PARTS_$*),$(PNR)/$*/equiv/routed.v,$(call pnr_routed,$*)),$(PNR)/$*/equiv,$(wildcard $(PNR)/$*/stages),$(call pnr_modules,$(PNR_BLOCKS_$*)))

pnr-report-%:
	$(PYTHON) syn/layout_report.py --unit $* --work $(PNR)/$*/flow \
	  --synth $(if $(PNR_PARTS_$*),$(PNR)/glue/$* $(addprefix $(PNR)/parts/,$(PNR_PARTS_$*)),$(PNR)/$*/synth)

# Lay out the whole reduced block as one design, a trial outside make pnr:
# the joined netlist of pnr-synth-txd_inline_top, with the lightened settings
# of syn/config.mk and the remedies of its global route (LAYOUT_ROUTABLE),
# into a folder of its own. It needs over 10 GB of memory.
pnr-whole: export LAYOUT_ROUTABLE = 1
pnr-whole:
	@test -f $(PNR)/$(PNR_TOP)/synth/netlist.v || $(MAKE) --no-print-directory pnr-synth-$(PNR_TOP)
	@mkdir -p $(PNR)/whole
	@echo "pnr: layout of the whole block with the routing remedies, log in $(PNR)/whole/flow.log"
	$(call LAYOUT,$(PNR_TOP),$(PNR)/$(PNR_TOP)/synth/netlist.v,$(PNR)/whole/flow)
	$(PYTHON) syn/layout_report.py --unit $(PNR_TOP) --work $(PNR)/whole/flow

# Lay out two macros of one kind between flops, to check that the router
# reaches every pin: register files 128 x 64 (kind 0), 64 x 64 (1) and
# 32 x 46 (2), and one-port RAMs 32 x 46 (3), 64 x 25 (4) and 256 x 256 (5)
MACRO_CHECK_KINDS ?= 0 1 2 3 4 5
pnr-macro-check:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-macro-,$(MACRO_CHECK_KINDS))

pnr-macro-%: SYNTH_DEFINES = TXD_CHECK_KIND=$*
pnr-macro-%:
	@mkdir -p $(PNR)/macro_$*
	@echo "pnr: macro check of kind $*, logs in $(PNR)/macro_$*"
	$(call SYNTH,txd_macro_check,syn/macro_check/files.f,$(PNR)/macro_$*/synth,)
	$(call LAYOUT,txd_macro_check,$(PNR)/macro_$*/synth/netlist.v,$(PNR)/macro_$*/flow)
	$(PYTHON) syn/layout_report.py --unit txd_macro_check --work $(PNR)/macro_$*/flow

# The netlist of the whole reduced build, from the synthesis of make pnr, for
# the gate-level runs and the equivalence check
GATE := $(BUILD)/gate
GATE_NETLIST := $(GATE)/txd_inline_top.v
GATE_SOURCE := $(PNR)/txd_inline_top/synth/netlist.v
GATE_TESTS ?= gate_smoke gate_table_err gate_version
GATE_TIMEOUT ?= 3600
GATE_J ?= 2
$(GATE_SOURCE):
	@$(MAKE) --no-print-directory pnr-synth-txd_inline_top

$(GATE_NETLIST): $(GATE_SOURCE)
	@mkdir -p $(GATE)
	cp $< $@

# Run top-level tests on that netlist from unknown values, with the ASAP7
# cell models
$(BUILD)/gate/cells.f:
	@mkdir -p $(dir $@)
	ls $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v $(PLATFORM_DIR)/verilog/stdcell/empty.v > $@

gate: gate-sim gate-equiv

gate-sim: $(GATE_NETLIST) $(BUILD)/gate/cells.f
	$(MAKE) --no-print-directory -j $(J) cases
	$(PYTHON) dv/run_tests.py -j $(GATE_J) --timeout $(GATE_TIMEOUT) --sim '$(GATE_SIM_CMD)' --only $(GATE_TESTS)

# Prove the parts of that netlist equal to their RTL: the top's glue with the
# units as black boxes, and each unit alone (gate-equiv-txd_ctrl) with the
# parts below it as black boxes. A bank part is proved as the bank with its
# own number (gate-equiv-txd_l2_bank_3). Each proof runs, and the target fails
# if any of them fails.
gate-equiv:
	@$(MAKE) --no-print-directory -k gate-equiv-glue $(addprefix gate-equiv-,$(PNR_PARTS_txd_inline_top))

gate-equiv-glue: $(PNR)/glue/txd_inline_top/netlist.v
	@mkdir -p $(GATE)/equiv
	$(PNR_DROP_PARAMETERS) $< > $(GATE)/equiv/glue.v
	$(call EQUIV_BOXED,txd_inline_top,$(PNR_FLIST),$(GATE)/equiv/glue.v,$(GATE)/equiv/glue,,$(PNR_BOXES_txd_inline_top))

gate-equiv-%: SYNTH_PARAMETERS = $(PNR_PARAMETERS_$*)
gate-equiv-%: SYNTH_BOXES_BY_PARAMETERS = $(if $(PNR_BOX_PARTS_$*),1,0)
gate-equiv-%: $(PNR)/parts/%/netlist.v
	@mkdir -p $(GATE)/equiv
	$(PNR_DROP_PARAMETERS) $< > $(GATE)/equiv/$*.v
	$(call EQUIV_BOXED,$(call pnr_module,$*),$(PNR_FLIST),$(GATE)/equiv/$*.v,$(GATE)/equiv/$*,$(wildcard $(PNR)/parts/$*.stages),$(PNR_BOXES_$*))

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

# Prove the small-size properties; sby runs from formal/ because its file paths are relative
FORMAL_PROOFS := $(patsubst formal/%.sby,%,$(wildcard formal/*.sby))
FORMAL_RUNS = $(foreach p,$(FORMAL_PROOFS),$(addprefix $(p).,$(filter-out ci%,\
  $(shell sed -n '/^\[tasks\]/,/^\[options\]/{/^[a-z]/p}' formal/$(p).sby))))
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 3
FORMAL_PKG := $(BUILD)/formal/pkg/txd_pkg.sv
FORMAL_MATCH_PKG := $(BUILD)/formal/pkg_match/txd_pkg.sv

# Runs that finish within the CI budget, as proof.task. Tasks named ci run a
# bounded proof at a lower depth that still reaches its covers, or, for the
# lane queue, the full proof with 2 entries per lane. The MSHR proof runs with
# 2 lanes in CI and with 4 lanes (its wide task) in make formal only.
FORMAL_CI ?= txd_hot_arb.prove txd_hot_arb.cover txd_lane_queue.ci txd_lane_queue.cover \
  txd_warp_sched.ci txd_warp_sched.cover txd_xpipe_addr.prove txd_xpipe_alloc.prove \
  txd_mshr.prove txd_mshr.cover txd_l2_bank.ci txd_l2_bank.cover txd_match_merge.ci txd_match_merge.cover
# The CI budget is CPU time. The wall-clock limit only stops a run that hangs,
# and is loose because a loaded machine stretches the wall time of every run.
FORMAL_CI_CPU ?= 300
FORMAL_CI_TIMEOUT ?= 3600

formal: $(FORMAL_PKG) $(FORMAL_MATCH_PKG)
	$(if $(FORMAL_PROOFS),,$(error no proof in formal/))
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) FORMAL_RUN_TIMEOUT=$(FORMAL_TIMEOUT) \
	  $(addprefix formal-run-,$(FORMAL_RUNS))

formal-ci: $(FORMAL_PKG) $(FORMAL_MATCH_PKG)
	@echo "formal-ci: $(words $(FORMAL_CI)) proof and cover runs, $(FORMAL_JOBS) at a time, each within $(FORMAL_CI_CPU) s of CPU and $(FORMAL_CI_TIMEOUT) s"
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) FORMAL_RUN_TIMEOUT=$(FORMAL_CI_TIMEOUT) FORMAL_RUN_CPU=$(FORMAL_CI_CPU) \
	  $(addprefix formal-run-,$(FORMAL_CI))

# Run one task of one proof, give its mode, depth and CPU time, and fail on the
# wall-time limit, on a CPU time over FORMAL_RUN_CPU seconds where that is set,
# or on any result other than a pass. formal/cpu_budget.py counts the user and
# system time of sby and of every process below it, the solvers included, and
# stops the whole tree once the budget is passed, because sby's own elapsed
# process time leaves the solvers out and it does not always wait for the
# solvers that it stops.
FORMAL_RUN_TIMEOUT ?= $(FORMAL_TIMEOUT)
FORMAL_RUN_CPU ?=
formal-run-%: $(FORMAL_PKG) $(FORMAL_MATCH_PKG)
	@p=$(basename $*); t=$(patsubst .%,%,$(suffix $*)); d=$(BUILD)/formal/$$p-$$t; \
	test -f formal/$$p.sby || { echo "formal: no proof formal/$$p.sby"; exit 1; }; \
	mode=$$(sed -n "s/^$$t: mode //p" formal/$$p.sby); \
	depth=$$(sed -n "s/^$$t: depth //p" formal/$$p.sby); \
	engine=$$(sed -n "/^\[engines\]/,/^\[/s/^$$t: //p" formal/$$p.sby); \
	echo "formal: $$p $$t started, $$mode by $$engine, depth $$depth"; \
	start=$$(date +%s); \
	$(PYTHON) formal/cpu_budget.py --label "formal: $$p $$t" --log $$d.log --report $$d.cpu \
	  --cwd formal --wall $(FORMAL_RUN_TIMEOUT) $(if $(FORMAL_RUN_CPU),--cpu $(FORMAL_RUN_CPU)) \
	  -- sby -f -d ../$$d $$p.sby $$t; rc=$$?; \
	secs=$$(($$(date +%s) - start)); \
	grep -h "summary: \(engine\|successful\|failed\|unreached\)\|DONE" $$d.log \
	  | sed "s/^SBY  *[0-9:]* \[[^]]*\] /formal: $$p $$t: /"; \
	if [ $$rc -ne 0 ]; then echo "formal: $$p $$t FAILED (rc $$rc) after $$secs s, log in $$d.log"; exit 1; fi; \
	cpu=$$(awk '$$1 == "cpu_s" && $$2 ~ /^[0-9.]+$$/ { printf "%.0f", $$2 }' $$d.cpu 2>/dev/null); \
	if [ -z "$$cpu" ]; then echo "formal: $$p $$t FAILED, no CPU time of its processes in $$d.cpu"; exit 1; fi; \
	own=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $$d.log | tail -n 1); \
	if [ -z "$$own" ]; then echo "formal: $$p $$t FAILED, no elapsed process time in $$d.log"; exit 1; fi; \
	echo "formal: $$p $$t passed, $$mode by $$engine, depth $$depth, in $$secs s, $$cpu s of CPU ($$own s by sby's own count)"

# Shrink the package sizes for the proofs, and fail if the edits no longer apply
$(FORMAL_PKG): rtl/pkg/txd_pkg.sv formal/small_sizes.sed
	mkdir -p $(dir $@)
	sed -f formal/small_sizes.sed $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq $$(grep -c '^s' formal/small_sizes.sed) \
	  || { echo "formal/small_sizes.sed no longer matches rtl/pkg/txd_pkg.sv"; rm -f $@; exit 1; }

# Narrow the match merge proof's fields further in a package of its own
$(FORMAL_MATCH_PKG): $(FORMAL_PKG) formal/match_sizes.sed
	mkdir -p $(dir $@)
	sed -f formal/match_sizes.sed $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq $$(grep -c '^s' formal/match_sizes.sed) \
	  || { echo "formal/match_sizes.sed no longer matches rtl/pkg/txd_pkg.sv"; rm -f $@; exit 1; }

# Run each planted fault of the mutant table against its test
mutants mutants-ci:
	$(MAKE) --no-print-directory -j $(J) cases
	$(PYTHON) dv/mutants/run.py -j $(J) --timeout $(MUTANT_TIMEOUT) \
	  --sim '$(SIM_CMD)' $(if $(filter mutants-ci,$@),--ci) $(if $(ROWS),--rows $(ROWS)) \
	  $(if $(MUTANT_BASELINE),--baseline-from $(MUTANT_BASELINE))

# Check and show the tools
tools:
	@for t in verilator verilator_coverage slang yosys sby eqy $(PYTHON) $(TOOL_PROGRAMS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
	verilator --version
	slang --version
	$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/simcache $(BUILD)/model $(BUILD)/cases $(BUILD)/mutants $(BUILD)/coverage
