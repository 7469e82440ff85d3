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

.PHONY: help lint test elab model synth pnr mutants formal formal-ci formal-listed coverage
.PHONY: $(addprefix pnr-,$(PNR_UNITS))
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint      Verilator and slang on every build ($(BUILDS))"
	@echo "make test      all tests of dv/tests.list (TESTS='name ..' picks some)"
	@echo "make elab      synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make mutants   run the mutant table dv/mutants/mutants.tsv"
	@echo "make coverage  line, branch and cover point coverage in Verilator (dv/coverage)"
	@echo "make formal    SymbiYosys proofs (formal/)"
	@echo "make model     protocol models (model/)"
	@echo "make synth     full-size synthesis at the slow corner into $(BUILD_DIR)/synth"
	@echo "make pnr       layout build, unit by unit, placed and routed into $(BUILD_DIR)/pnr"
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
# Tests and mutants
# ============================================================================

# The testbenches take the register header through a generated package, so a
# package older than the header fails the target.
test:
	dv/top/mnd_regs_pkg.sh --check
	TEST_CACHE=1 dv/run_tests.sh

mutants:
	dv/mutants/run.sh

coverage:
	dv/coverage/run.sh

# ============================================================================
# Formal proofs
# ============================================================================

# SymbiYosys proofs of the miss path, victim choice and data-array bounds,
# longest first, so make -j starts it at once.  Every proof of formal/ must be
# listed, so none is left out unnoticed.
FORMAL_PROOFS  := dhit drelease dmiss mshr order answers victim
FORMAL_TIMEOUT ?= 3600
FORMAL_FILES   := $(basename $(notdir $(wildcard formal/*.sby)))

# The hit-bound run (dhit) is left out of CI because its bounded check has not
# reached its depth of 32 within the time-out since the refetch and scrub
# paths entered the data array. It still runs under make formal.
FORMAL_CI      := $(filter-out dhit,$(FORMAL_PROOFS))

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
	@start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD_DIR)/formal/$* formal/$*.sby \
	  > $(BUILD_DIR)/formal/$*.log 2>&1; code=$$?; \
	status=$$(head -n 1 $(BUILD_DIR)/formal/$*/status 2> /dev/null); \
	seconds=$$(($$(date +%s) - start)); \
	if [[ $$code == 0 && $$status == PASS* ]]; then \
	  echo "PASS   formal $* in $$seconds s"; \
	else \
	  echo "FAIL   formal $* (exit $$code, status '$$status') in $$seconds s, see $(BUILD_DIR)/formal/$*.log"; \
	  exit 1; \
	fi

# ============================================================================
# Outside CI
# ============================================================================

model:
	$(MAKE) -C model

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,$(full_TOP),$(full_PARAMS),$(full_LIST),$(SYNTH_SDC),$(BUILD_DIR)/synth,$(JOBS)) \
	  2>&1 | tee $(BUILD_DIR)/synth/synth.log; exit $${PIPESTATUS[0]}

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
PNR_THREADS ?= 4
PNR_INPUTS  := $(filter %.sv,$(file < $(layout_LIST))) $(layout_LIST) $(SYNTH_SDC) \
               syn/mnd_llc.sdc $(PNR_CONFIG) pnr/corners.tcl pnr/hold.tcl pnr/units.mk \
               tools/synth.tcl tools/flow.mk
PNR_DONE    := $(foreach unit,$(PNR_UNITS),$(BUILD_DIR)/pnr/$(unit)/seconds)

pnr: $(PNR_DONE)
	python3 pnr/summary.py --units $(PNR_UNITS) --tops $(foreach unit,$(PNR_UNITS),$($(unit)_TOP)) \
	  --build $(BUILD_DIR)/pnr | tee $(BUILD_DIR)/pnr/summary.txt; exit $${PIPESTATUS[0]}

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(BUILD_DIR)/pnr/%/seconds

$(PNR_DONE): $(BUILD_DIR)/pnr/%/seconds: $(PNR_INPUTS)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@rm -rf $(BUILD_DIR)/pnr/$*
	@mkdir -p $(BUILD_DIR)/pnr/$*/synth
	@start=$$(date +%s); \
	$(call synth_run,$($*_TOP),$($*_PARAMS) stages=$(BUILD_DIR)/pnr/$*/synth/stages reference=$(BUILD_DIR)/pnr/$*/synth/$($*_TOP).ref.v,$(layout_LIST),$(SYNTH_SDC),$(BUILD_DIR)/pnr/$*/synth,$(PNR_THREADS)) \
	  > $(BUILD_DIR)/pnr/$*/synth/synth.log 2>&1 || { echo "FAIL   pnr $* synthesis, see $(BUILD_DIR)/pnr/$*/synth/synth.log"; exit 1; }; \
	$(call pnr_run,$(PNR_CONFIG),$($*_TOP),$(BUILD_DIR)/pnr/$*/synth/$($*_TOP).v,$(BUILD_DIR)/pnr/$*,$(PNR_THREADS)) \
	  > $(BUILD_DIR)/pnr/$*/flow.log 2>&1 || { echo "FAIL   pnr $* layout, see $(BUILD_DIR)/pnr/$*/flow.log"; exit 1; }; \
	echo $$(($$(date +%s) - start)) > $@; \
	echo "DONE   pnr $* in $$(cat $@) s"
