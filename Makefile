# ============================================================================
# Makefile : checks, coverage, proofs and synthesis
# ============================================================================

SHELL := bash

include tools/flow.mk
include rtl/builds.mk
include pnr/units.mk

BUILD_DIR       ?= build
JOBS            ?= $(shell nproc)
# Wall-clock guard of one run.  Each run keeps to one thread, so a long test on
# a busy 2-core machine needs the margin; hangs are caught in cycles by the
# testbenches themselves.
TEST_TIMEOUT    ?= 900
TESTS           ?=

CHECKER_LIST    := rtl/mnd_chk.f
VERILATOR_WAIVE := rtl/lint/verilator.vlt
SLANG_WAIVE     := rtl/lint/slang.f
MODEL_DIR       := dv/models
MACRO_MODELS    := $(sort $(wildcard $(MODEL_DIR)/*.sv))
SYNTH_SDC       := syn/mnd_llc_synth.sdc

export BUILD_DIR JOBS TEST_TIMEOUT TESTS

# ============================================================================
# Builds ready to check
# ============================================================================

# A build is checked once its top module's file is in its file list.
top_listed = $(filter $($(1)_TOP).sv %/$($(1)_TOP).sv,$(file < $($(1)_LIST)))
READY      := $(foreach build,$(BUILDS),$(if $(call top_listed,$(build)),$(build)))
NOT_READY  := $(filter-out $(READY),$(BUILDS))

not_checked = $(foreach build,$(NOT_READY),\
  echo "NOT CHECKED: $(1) of build $(build), top $($(build)_TOP) is not in $($(build)_LIST) yet";)

.PHONY: help lint test test-report elab model synth pnr mutants formal formal-ci formal-listed coverage
.PHONY: $(addprefix pnr-,$(PNR_UNITS))
.PHONY: help lint test elab model synth mutants formal formal-ci formal-listed coverage
.PHONY: synth-layout equiv equiv-units equiv-routed equiv-top gatesim
.PHONY: $(addprefix equiv-unit-,$(PNR_UNITS)) $(addprefix equiv-routed-,$(PNR_UNITS))
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint      Verilator and slang on every build ($(BUILDS))"
	@echo "make test      all tests of dv/tests.list (TESTS='name ..' picks some)"
	@echo "make test-report   the reported figures of dv/report.list, outside CI"
	@echo "make elab      synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make mutants   run the mutant table dv/mutants/mutants.tsv"
	@echo "make coverage  line, branch and cover point coverage in Verilator (dv/coverage)"
	@echo "make formal    SymbiYosys proofs (formal/)"
	@echo "make model     protocol models (model/)"
	@echo "make synth     full-size synthesis at the slow corner, unit by unit, into $(BUILD_DIR)/synth"
	@echo "make synth-whole   the same build in one run, into $(BUILD_DIR)/synth_whole"
	@echo "make unit-params   each unit's parameters against its instances in the full and layout builds"
	@echo "make pnr       layout build, unit by unit, placed and routed into $(BUILD_DIR)/pnr"
	@echo "make equiv     layout build synthesized and proved equal to its RTL"
	@echo "make equiv-units   the same proof for each unit synthesized by make pnr"
	@echo "make equiv-routed  the same proof for each unit routed by make pnr"
	@echo "make equiv-top     top level of the layout build, units as black boxes, proved equal to its RTL"
	@echo "make gatesim   layout-build netlist from X through one top-level test"
	@echo "JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) s per test"

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(READY))
	@$(call not_checked,lint)
	@echo "lint: $(words $(READY)) of $(words $(BUILDS)) builds checked"

$(addprefix lint-,$(BUILDS)): lint-%:
	$(call lint_verilator,$($*_TOP),$($*_PARAMS),$($*_LIST) $(CHECKER_LIST),$(MODEL_DIR),$(VERILATOR_WAIVE))
	$(call lint_slang,$($*_TOP),$($*_PARAMS),$($*_LIST) $(CHECKER_LIST),$(MODEL_DIR),$(SLANG_WAIVE))

# ============================================================================
# Elaboration check
# ============================================================================

elab: $(addprefix elab-,$(READY))
	@$(call not_checked,elab)
	@echo "elab: $(words $(READY)) of $(words $(BUILDS)) builds checked"

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call elab_check,$($*_TOP),$($*_PARAMS),$($*_LIST),$(MACRO_MODELS))

# ============================================================================
# Unit parameters
# ============================================================================

# Synthesis and layout build each unit alone, so each unit is elaborated with
# the parameters it is built with and compared with every instance of it in
# mnd_llc: the layout build against pnr/units.mk, the full build against the
# module defaults. Copies of a unit may differ only in an index constant
# (*_INDEX), and one copy must match the unit exactly.
PARAMS_DIR         := $(BUILD_DIR)/params
layout_unit_params  = $($(1)_PARAMS)
full_unit_params    =

.PHONY: unit-params unit-params-layout unit-params-full

unit-params: unit-params-layout unit-params-full

unit-params-layout unit-params-full: unit-params-%:
	@rm -rf $(PARAMS_DIR)/$* && mkdir -p $(PARAMS_DIR)/$*
	@$(call elab_dump,$($*_TOP),$($*_PARAMS),$($*_LIST),$(MODEL_DIR),$(PARAMS_DIR)/$*/$($*_TOP).json) \
	  > $(PARAMS_DIR)/$*/$($*_TOP).log 2>&1 || { echo "FAIL   $* build elaboration, see $(PARAMS_DIR)/$*/$($*_TOP).log"; exit 1; }
	@$(foreach unit,$(PNR_UNITS),\
	  $(call elab_dump,$($(unit)_TOP),$(call $*_unit_params,$(unit)),$($*_LIST),$(MODEL_DIR),$(PARAMS_DIR)/$*/$(unit).json) \
	  > $(PARAMS_DIR)/$*/$(unit).log 2>&1 || { echo "FAIL   $* $(unit) elaboration, see $(PARAMS_DIR)/$*/$(unit).log"; exit 1; };)
	@python3 pnr/check_params.py --build $* --design $(PARAMS_DIR)/$*/$($*_TOP).json \
	  $(foreach unit,$(PNR_UNITS),--unit $(unit) $($(unit)_TOP) $(PARAMS_DIR)/$*/$(unit).json); \
	code=$$?; rm -f $(PARAMS_DIR)/$*/*.json; exit $$code

# ============================================================================
# Tests and mutants
# ============================================================================

# The testbenches take the register header through a generated package, so a
# package older than the header fails the target.
test:
	dv/top/mnd_regs_pkg.sh --check
	TEST_CACHE=1 dv/run_tests.sh

# Figures that the specification asks to be reported without a limit run
# outside CI, in a folder of their own.
test-report:
	dv/top/mnd_regs_pkg.sh --check
	TEST_LIST=dv/report.list TEST_DIR=report KNOWN_LIST=/dev/null dv/run_tests.sh

mutants:
	dv/mutants/run.sh

coverage:
	dv/coverage/run.sh

# ============================================================================
# Formal proofs
# ============================================================================

# SymbiYosys proofs of the miss path, victim choice, data-array bounds and of
# mutants proved equal to the RTL, longest first, so make -j starts it at
# once.  Every proof of formal/ must be listed, so none is left out unnoticed.
MUTANT_ROWS    := m081 m087 m111 m132 m136
FORMAL_MITERS  := $(foreach row,$(MUTANT_ROWS),$(row)_equiv $(row)_control)
FORMAL_PROOFS  := order drelease dmiss dhit ddone dnofill mshr mshr_cover order_short answers victim \
                  $(FORMAL_MITERS) window window_cover window_control window_quiet \
                  ready_copy ready_copy_control
FORMAL_TIMEOUT ?= 3600
FORMAL_FILES   := $(basename $(notdir $(wildcard formal/*.sby)))

# The order proof at its full depth takes far longer than the CI budget since
# the write slots joined it, so CI runs the same harness at a shallower bound.
# Both bounds are tasks of order.sby, so they read one file list. The cover of
# a prefetch MSHR's whole life takes about ten minutes and runs in make formal.
# The mutant miters run in CI through make mutants, which runs the proofs of
# every row in dv/mutants/proved.list, so formal-ci leaves them out.
FORMAL_CI      := $(filter-out order mshr_cover $(FORMAL_MITERS),$(FORMAL_PROOFS))
FORMAL_SBY_order_short  := order
FORMAL_TASK_order       := full
FORMAL_TASK_order_short := short

# The MSHR proof's cover task shows a prefetch entry's whole life within the
# proof's depth
FORMAL_SBY_mshr_cover   := mshr
FORMAL_TASK_mshr        := proof
FORMAL_TASK_mshr_cover  := cover

# A mutant proved equal to the RTL is compared as the table applies it, so
# its file is written from the table first. The control task frees a register
# that hides the mutated one, or drops the harness's input assumption, and
# must fail, so a miter that cannot tell the two apart is caught.
define mutant_miter
FORMAL_MUTANT_$(1)_equiv   := $(1)
FORMAL_MUTANT_$(1)_control := $(1)
FORMAL_SBY_$(1)_equiv      := $(1)_equiv
FORMAL_SBY_$(1)_control    := $(1)_equiv
FORMAL_TASK_$(1)_equiv     := proof
FORMAL_TASK_$(1)_control   := control
FORMAL_EXPECT_$(1)_control := FAIL
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_miter,$(row))))

# The checker reset window is proved with its controls, so a guard that never
# opens, or opens without a reset, fails here.
FORMAL_SBY_window_cover      := window
FORMAL_SBY_window_control    := window
FORMAL_SBY_window_quiet      := window
FORMAL_TASK_window           := proof
FORMAL_TASK_window_cover     := cover
FORMAL_TASK_window_control   := control
FORMAL_TASK_window_quiet     := quiet
FORMAL_EXPECT_window_control := FAIL
FORMAL_EXPECT_window_quiet   := FAIL

# The router's ready registers are proved equal to the complement of their
# skid flags. The control task faults a copy of the input stage in the run's
# folder and must fail.
FORMAL_SBY_ready_copy_control    := ready_copy
FORMAL_TASK_ready_copy           := proof
FORMAL_TASK_ready_copy_control   := control
FORMAL_EXPECT_ready_copy_control := FAIL

formal: formal-listed $(addprefix formal-,$(FORMAL_PROOFS))

formal-ci: formal-listed $(addprefix formal-,$(FORMAL_CI))

formal-listed:
	@test -z "$(filter-out $(FORMAL_PROOFS),$(FORMAL_FILES))" || \
	  { echo "formal: $(filter-out $(FORMAL_PROOFS),$(FORMAL_FILES)) not in FORMAL_PROOFS"; exit 1; }

# A proof passes only when sby exits 0 and its status reads PASS, so a time-out,
# an undecided proof or an error fails.  The abc engine hangs with a long
# TMPDIR, so it gets /tmp.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD_DIR)/formal
	@$(if $(FORMAL_MUTANT_$*),dv/mutants/apply.sh $(FORMAL_MUTANT_$*) $(BUILD_DIR)/formal/$*.mutant)
	@start=$$(date +%s); \
	MUTANT_DIR=$(abspath $(BUILD_DIR)/formal/$*.mutant) \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD_DIR)/formal/$* \
	  formal/$(or $(FORMAL_SBY_$*),$*).sby $(FORMAL_TASK_$*) \
	  > $(BUILD_DIR)/formal/$*.log 2>&1; code=$$?; \
	status=$$(head -n 1 $(BUILD_DIR)/formal/$*/status 2> /dev/null); \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 && $$status == $(or $(FORMAL_EXPECT_$*),PASS)* ]]; then \
	  echo "PASS   formal $* in $$seconds s$(if $(FORMAL_EXPECT_$*),$(eq_space)(status $(FORMAL_EXPECT_$*) as expected))"; \
	else \
	  echo "FAIL   formal $* (exit $$code, status '$$status') in $$seconds s, see $(BUILD_DIR)/formal/$*.log"; \
	  exit 1; \
	fi

# ============================================================================
# Outside CI
# ============================================================================

model:
	$(MAKE) -C model

# The full build does not fit one run in 24 GiB, so each distinct unit of
# mnd_llc is synthesized alone at full size, and the top with every unit as a
# black box. The units' parameter defaults are the full-size values that
# mnd_llc passes them, so no parameter is given, and unit-params-full checks
# this first. The eight slices and the four port adapters differ only in the
# index constants, of which index 0 is built. SYNTH_PARALLEL runs go at once,
# at high effort, since at the default effort paths that no change touched
# moved by up to 400 ps between runs. A run that fails leaves no summary, and
# syn/summary.py then fails the target, as it does on negative slack by
# the synthesizer's estimate of the layout, which counts the buffering of
# high fan-out nets. The slack before buffering is listed beside it. The port
# delays of syn/mnd_llc.sdc bound every path that crosses a unit's ports.
SYNTH_DIR       := $(BUILD_DIR)/synth
SYNTH_THREADS   ?= 3
SYNTH_PARALLEL  ?= 2
SYNTH_EFFORT    ?= high
SYNTH_UNITS     := $(PNR_UNITS)
SYNTH_RUNS      := $(SYNTH_UNITS) top
SYNTH_BOXES     := $(subst $(eq_space),$(eq_comma),$(foreach unit,$(SYNTH_UNITS),$($(unit)_TOP)))
synth_top        = $(if $(filter top,$(1)),$(full_TOP),$($(1)_TOP))
synth_params     = effort=$(SYNTH_EFFORT) $(if $(filter top,$(1)),$(full_PARAMS) blackboxes=$(SYNTH_BOXES))

.PHONY: $(addprefix synth-,$(SYNTH_RUNS)) synth-whole

synth: unit-params-full
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "$$(git log -1 --format=%h -- rtl ':!rtl/chk' ':!rtl/lint')$$(git diff --quiet HEAD -- rtl ':!rtl/chk' ':!rtl/lint' || echo -modified)" > $(SYNTH_DIR)/commit
	-@$(MAKE) --no-print-directory -k -j$(SYNTH_PARALLEL) $(addprefix synth-,$(SYNTH_RUNS))
	@python3 syn/summary.py --build $(SYNTH_DIR) --runs $(SYNTH_RUNS) | tee $(SYNTH_DIR)/summary.txt; exit $${PIPESTATUS[0]}

# The whole full build in one run, outside make synth, in about 9 GB
synth-whole:
	@test -n "$(FLOW_HOME)" || { echo "synth-whole: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@rm -rf $(BUILD_DIR)/synth_whole/whole && mkdir -p $(BUILD_DIR)/synth_whole/whole
	$(call synth_run,$(full_TOP),$(full_PARAMS),$(full_LIST),$(SYNTH_SDC),$(BUILD_DIR)/synth_whole/whole,$(SYNTH_THREADS)) \
	  > $(BUILD_DIR)/synth_whole/whole/synth.log 2>&1 || { echo "FAIL   synth whole, see $(BUILD_DIR)/synth_whole/whole/synth.log"; exit 1; }
	@python3 syn/summary.py --build $(BUILD_DIR)/synth_whole --runs whole

$(addprefix synth-,$(SYNTH_RUNS)): synth-%:
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@start=$$(date +%s); \
	$(call synth_run,$(call synth_top,$*),$(call synth_params,$*),$(full_LIST),$(SYNTH_SDC),$(SYNTH_DIR)/$*,$(SYNTH_THREADS)) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1; code=$$?; \
	echo $$(($$(date +%s) - start)) > $(SYNTH_DIR)/$*/seconds; \
	if [[ $$code == 0 ]]; then \
	  echo "DONE   synth $* in $$(cat $(SYNTH_DIR)/$*/seconds) s"; \
	else \
	  echo "FAIL   synth $* (exit $$code), see $(SYNTH_DIR)/$*/synth.log"; \
	  rm -f $(SYNTH_DIR)/$*/summary.txt; exit 1; \
	fi

# ============================================================================
# Layout
# ============================================================================

# The layout build is placed and routed unit by unit (pnr/units.mk), each unit
# synthesized alone and taken through the flow with pnr/config.mk and the
# layout constraints.  A unit is redone when a source, a constraint or a
# setting is newer than its last run.  A unit's recipe fails only when a step
# fails, and pnr/summary.py then fails the run on a DRC violation, negative
# slack or a missing report.
PNR_CONFIG  := pnr/config.mk
PNR_THREADS ?= 3
PNR_INPUTS  := $(filter %.sv,$(file < $(layout_LIST))) $(layout_LIST) $(SYNTH_SDC) \
               syn/mnd_llc.sdc $(PNR_CONFIG) pnr/corners.tcl pnr/macros.tcl pnr/spine.tcl pnr/pin_edges.tcl pnr/route_hold.tcl pnr/units.mk \
               tools/synth.tcl tools/flow.mk
PNR_DONE    := $(foreach unit,$(PNR_UNITS),$(BUILD_DIR)/pnr/$(unit)/seconds)

pnr: unit-params-layout $(PNR_DONE)
	python3 pnr/summary.py --units $(PNR_UNITS) --tops $(foreach unit,$(PNR_UNITS),$($(unit)_TOP)) \
	  --build $(BUILD_DIR)/pnr | tee $(BUILD_DIR)/pnr/summary.txt; exit $${PIPESTATUS[0]}

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(BUILD_DIR)/pnr/%/seconds

$(PNR_DONE): $(BUILD_DIR)/pnr/%/seconds: $(PNR_INPUTS)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@rm -rf $(BUILD_DIR)/pnr/$*
	@mkdir -p $(BUILD_DIR)/pnr/$*/synth
	@echo "$$(git log -1 --format=%h -- rtl ':!rtl/chk' ':!rtl/lint')$$(git diff --quiet HEAD -- rtl ':!rtl/chk' ':!rtl/lint' || echo -modified)" > $(BUILD_DIR)/pnr/$*/commit
	@start=$$(date +%s); \
	$(call synth_run,$($*_TOP),$($*_PARAMS) stages=$(BUILD_DIR)/pnr/$*/synth/stages reference=$(BUILD_DIR)/pnr/$*/synth/$($*_TOP).ref.v,$(layout_LIST),$(SYNTH_SDC),$(BUILD_DIR)/pnr/$*/synth,$(PNR_THREADS)) \
	  > $(BUILD_DIR)/pnr/$*/synth/synth.log 2>&1 || { echo "FAIL   pnr $* synthesis, see $(BUILD_DIR)/pnr/$*/synth/synth.log"; exit 1; }; \
	$(call pnr_run,$(PNR_CONFIG),$($*_TOP),$(BUILD_DIR)/pnr/$*/synth/$($*_TOP).v,$(BUILD_DIR)/pnr/$*,$(PNR_THREADS)) \
	  > $(BUILD_DIR)/pnr/$*/flow.log 2>&1 || { echo "FAIL   pnr $* layout, see $(BUILD_DIR)/pnr/$*/flow.log"; exit 1; }; \
	echo $$(($$(date +%s) - start)) > $@; \
	echo "DONE   pnr $* in $$(cat $@) s"
# Equivalence and gate-level simulation (outside CI)
# ============================================================================

# The layout build is synthesized once with the inner stages that guide the
# proof.  Each proof runs in the layout folder, with its inputs one folder
# below, and passes only on exit 0, so a difference, no answer within the
# budget or a refused input fails.
LAYOUT_DIR      = $(BUILD_DIR)/layout
LAYOUT_NETLIST  = $(LAYOUT_DIR)/synth/$(layout_TOP).v
LAYOUT_SOURCES := $(filter %.sv,$(file < $(layout_LIST)))
EQ_BUDGET      ?= 3600
GATE_LIST      := dv/top/tb_top_netlist.f
GATE_TEST      ?= port_order
GATE_SEED      ?= 1
GATE_TIMEOUT   ?= 7200

synth-layout: $(LAYOUT_NETLIST)

$(LAYOUT_NETLIST): $(LAYOUT_SOURCES) $(layout_LIST) $(SYNTH_SDC) syn/mnd_llc.sdc tools/synth.tcl
	@test -n "$(FLOW_HOME)" || { echo "synth-layout: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@rm -f $@ && mkdir -p $(LAYOUT_DIR)/synth
	@start=$$(date +%s); \
	$(call synth_proof_run,$(layout_TOP),$(layout_PARAMS),$(layout_LIST),$(SYNTH_SDC),$(LAYOUT_DIR)/synth,$(EQ_THREADS)) \
	  > $(LAYOUT_DIR)/synth/synth.log 2>&1; code=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 && -s $@ ]]; then \
	  echo "PASS   synthesis of the layout build in $$seconds s"; \
	else \
	  echo "FAIL   synthesis of the layout build (exit $$code), see $(LAYOUT_DIR)/synth/synth.log"; \
	  rm -f $@; exit 1; \
	fi

# $(1) name, $(2) netlist folder below the layout folder
define prove_netlist
	@$(call eq_job,$(LAYOUT_DIR)/eq_$(1).yaml,synth/$(layout_TOP).ref.v,$(2)/$(layout_TOP).v,synth/stages,$(layout_TOP),$(EQ_BUDGET),eq_$(1))
	@start=$$(date +%s); \
	$(call eq_run,$(LAYOUT_DIR),eq_$(1).yaml) > eq_$(1).out 2>&1; code=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 ]]; then \
	  echo "PASS   $(1) netlist equal to the RTL in $$seconds s"; \
	else \
	  echo "FAIL   $(1) netlist against the RTL (exit $$code) in $$seconds s, see $(LAYOUT_DIR)/eq_$(1).out"; \
	  exit 1; \
	fi
endef

equiv: $(LAYOUT_NETLIST)
	$(call prove_netlist,synth,synth)

# The layout flow synthesizes and routes the layout build unit by unit
# (PNR_UNITS, with each unit's top and parameters).  Each unit's RTL is
# written as its reference, and the netlist and the stages of the unit's own
# synthesis are copied below the unit's proof folder.
PNR_DIR        ?= $(BUILD_DIR)/pnr
UNIT_DIR        = $(BUILD_DIR)/equiv
PROOF_UNITS    ?= $(PNR_UNITS)

# $(1) unit, $(2) synth or routed, $(3) netlist
define prove_unit
	@top=$($(1)_TOP); \
	stages=$(PNR_DIR)/$(1)/synth/stages; \
	folder=$(UNIT_DIR)/$(1)/$(2); \
	if [[ -z $$top || ! -f $(3) || ! -d $$stages ]]; then \
	  echo "FAIL   $(2) $(1) (no top, netlist or stages in $(PNR_DIR)/$(1))"; exit 1; \
	fi; \
	rm -rf $$folder && mkdir -p $$folder/in && \
	cp $(3) $$folder/in/$$top.v && cp -r $$stages $$folder/in/stages && \
	$(call eq_reference,$$top,$($(1)_PARAMS),$(layout_LIST),$$folder/in/$$top.ref.v) \
	  > $$folder/reference.log 2>&1 || { echo "FAIL   $(2) $(1) reference, see $$folder/reference.log"; exit 1; }; \
	$(call eq_job,$$folder/eq.yaml,in/$$top.ref.v,in/$$top.v,in/stages,$$top,$(EQ_BUDGET),eq); \
	start=$$(date +%s); \
	$(call eq_run,$$folder,eq.yaml) > eq.out 2>&1; code=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 ]]; then \
	  echo "PASS   $(2) $(1) ($$top) equal to the RTL in $$seconds s"; \
	else \
	  echo "FAIL   $(2) $(1) ($$top) against the RTL (exit $$code) in $$seconds s, see $$folder/eq.out"; \
	  exit 1; \
	fi
endef

equiv-units: $(addprefix equiv-unit-,$(PROOF_UNITS))
	@test -n "$(PROOF_UNITS)" || { echo "equiv-units: no unit is listed"; exit 1; }

equiv-routed: $(addprefix equiv-routed-,$(PROOF_UNITS))
	@test -n "$(PROOF_UNITS)" || { echo "equiv-routed: no unit is listed"; exit 1; }

$(addprefix equiv-unit-,$(PNR_UNITS)): equiv-unit-%:
	$(call prove_unit,$*,synth,$(PNR_DIR)/$*/synth/$($*_TOP).v)

$(addprefix equiv-routed-,$(PNR_UNITS)): equiv-routed-%:
	$(call prove_unit,$*,routed,$(PNR_DIR)/$*/results/asap7/$($*_TOP)/base/6_final.v)

# The top level of the layout build (reset stages, port gates and wiring) is
# synthesized with every unit of pnr/units.mk as a black box, one box for each
# set of parameters, and proved equal to its RTL with the boxes compared at
# their pins.
TOP_DIR        = $(BUILD_DIR)/top
TOP_BOXES     := $(subst $(eq_space),$(eq_comma),$(foreach unit,$(PNR_UNITS),$($(unit)_TOP)))

equiv-top:
	@test -n "$(FLOW_HOME)" || { echo "equiv-top: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@rm -rf $(TOP_DIR) && mkdir -p $(TOP_DIR)/in
	@start=$$(date +%s); \
	$(call synth_proof_run,$(layout_TOP),$(layout_PARAMS) blackboxes=$(TOP_BOXES),$(layout_LIST),$(SYNTH_SDC),$(TOP_DIR)/synth,$(EQ_THREADS)) \
	  > $(TOP_DIR)/synth.log 2>&1 || { echo "FAIL   top synthesis, see $(TOP_DIR)/synth.log"; exit 1; }; \
	cp $(TOP_DIR)/synth/$(layout_TOP).v $(TOP_DIR)/synth/$(layout_TOP).ref.v $(TOP_DIR)/synth/$(layout_TOP).ref.v.boxes $(TOP_DIR)/in/ && \
	cp -r $(TOP_DIR)/synth/stages $(TOP_DIR)/in/stages && \
	$(call eq_job,$(TOP_DIR)/eq.yaml,in/$(layout_TOP).ref.v,in/$(layout_TOP).v,in/stages,$(layout_TOP),$(EQ_BUDGET),eq); \
	$(call eq_run,$(TOP_DIR),eq.yaml) > eq.out 2>&1; code=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 ]]; then \
	  echo "PASS   top level ($(layout_TOP), units as black boxes) equal to the RTL in $$seconds s"; \
	else \
	  echo "FAIL   top level against the RTL (exit $$code) in $$seconds s, see $(TOP_DIR)/eq.out"; \
	  exit 1; \
	fi

# One top-level test on the netlist, from X, then the port rules of the
# testbench, which include known handshake outputs from the first cycle out
# of reset
gatesim: $(LAYOUT_NETLIST)
	@mkdir -p $(LAYOUT_DIR)/gatesim
	@start=$$(date +%s); \
	timeout -k 10 $(GATE_TIMEOUT) $(call gate_sim,$(LAYOUT_NETLIST),$(GATE_LIST),tb_top,$(layout_PARAMS),$(GATE_SEED),$(LAYOUT_DIR)/gatesim/status.txt,+TEST=$(GATE_TEST)) \
	  > $(LAYOUT_DIR)/gatesim/sim.log 2>&1 < /dev/null; code=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 ]] && grep -qx 'TEST PASSED' $(LAYOUT_DIR)/gatesim/sim.log; then \
	  echo "PASS   netlist test $(GATE_TEST) in $$seconds s, $$(grep -o 'test ran [0-9]* cycles' $(LAYOUT_DIR)/gatesim/sim.log)"; \
	else \
	  echo "FAIL   netlist test $(GATE_TEST) (exit $$code) in $$seconds s, see $(LAYOUT_DIR)/gatesim/sim.log"; \
	  exit 1; \
	fi
