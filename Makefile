# ============================================================================
# Makefile : lint, tests, elaboration check, synthesis and mutants
# ============================================================================

SHELL := bash

include tools/flow.mk
include rtl/builds.mk

BUILD_DIR       ?= build
JOBS            ?= $(shell nproc)
TEST_TIMEOUT    ?= 300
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

.PHONY: help lint test elab model synth mutants formal
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint      Verilator and slang on every build ($(BUILDS))"
	@echo "make test      all tests of dv/tests.list (TESTS='name ..' picks some)"
	@echo "make elab      synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make mutants   run the mutant table dv/mutants/mutants.tsv"
	@echo "make model     protocol models (model/)"
	@echo "make formal    SymbiYosys proofs (formal/)"
	@echo "make synth     full-size synthesis at the slow corner into $(BUILD_DIR)/synth"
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

test:
	dv/run_tests.sh

mutants:
	dv/mutants/run.sh

# ============================================================================
# Outside CI
# ============================================================================

model:
	$(MAKE) -C model

# SymbiYosys proofs of the miss path, victim choice and data-array bounds.
# The abc engine hangs with a long TMPDIR, so it gets /tmp.
FORMAL_PROOFS := victim mshr answers order dmiss dhit

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD_DIR)/formal
	TMPDIR=/tmp sby -f -d $(BUILD_DIR)/formal/$* formal/$*.sby

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow scripts folder"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,$(full_TOP),$(full_PARAMS),$(full_LIST),$(SYNTH_SDC),$(BUILD_DIR)/synth,$(JOBS)) \
	  2>&1 | tee $(BUILD_DIR)/synth/synth.log; exit $${PIPESTATUS[0]}
