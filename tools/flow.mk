# ============================================================================
# flow.mk : tool commands and options for the top Makefile
# ============================================================================

# ============================================================================
# Lint
# ============================================================================

# $(1) top, $(2) NAME=VALUE parameters, $(3) file lists, $(4) macro model folder,
# $(5) waiver file
lint_verilator = verilator --lint-only -Wall --quiet --top-module $(1) \
  $(addprefix -G,$(2)) -y $(4) $(5) $(addprefix -f ,$(3))

lint_slang = slang -q -Wextra -Werror -f $(5) --top $(1) \
  $(addprefix -G,$(2)) -y $(4) $(addprefix -f ,$(3))

# ============================================================================
# Elaboration check
# ============================================================================

# $(1) top, $(2) NAME=VALUE parameters, $(3) file lists, $(4) macro model files
elab_check = gatesyn lint --rules chip --no-latches --top $(1) \
  $(addprefix -G,$(2)) $(addprefix --ours ,$(4)) $(addprefix -f ,$(3))

# ============================================================================
# Simulation
# ============================================================================

# Assertions are on by default and stay on.  The status file tells a refused
# build apart from a run that failed a check.  The runner starts one test per
# core, so each run keeps to one thread: the default of one thread per core for
# build and run oversubscribes the machine and costs about a third more CPU.
# The first error or failed assertion ends the run, with status "stopped", so a
# failing test does not run on to its time-out.
SIM             := poppy sim
SIM_FLAGS       := --threads 1 --build-threads 1 --stop-after-errors 1
SIM_LIST_OPT    := -f
SIM_TOP_OPT     := --top
SIM_SEED_OPT    := --seed
SIM_STATUS_OPT  := --status-ended --status
SIM_REFUSED     := refused
SIM_RANDOM_INIT := --two-state=random:@SEED@ --two-state-module @MODULE@

# Compiled designs are kept in the cache folder and reused by runs of the same
# sources and options, whatever their seed and plusargs. Runs with DPI-C code
# or a two-state part are compiled anew each time, and say nothing of it.
SIM_CACHE_OPT   := --cache

export SIM SIM_FLAGS SIM_LIST_OPT SIM_TOP_OPT SIM_SEED_OPT
export SIM_STATUS_OPT SIM_REFUSED SIM_RANDOM_INIT SIM_CACHE_OPT

# ============================================================================
# Synthesis
# ============================================================================

# $(1) top, $(2) NAME=VALUE parameters, $(3) file list, $(4) constraints,
# $(5) output folder, $(6) threads
synth_run = gatesyn tools/synth.tcl top=$(1) list=$(3) sdc=$(4) out=$(5) \
  platform=$(FLOW_HOME)/platforms/asap7 threads=$(6) $(2)

# ============================================================================
# Place and route
# ============================================================================

# The stock OpenROAD-flow-scripts run on the synthesized netlist, with laypnr
# in place of openroad.  The make goal is the final report, so the flow stops
# short of the GDS merge.
# $(1) flow configuration, $(2) design, $(3) netlist, $(4) work folder,
# $(5) threads
pnr_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) DESIGN_NAME=$(2) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(5) \
  $(abspath $(4))/logs/asap7/$(2)/base/6_report.log
