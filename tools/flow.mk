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
# Unit parameters
# ============================================================================

# Elaborated design as JSON, from which each instance's parameters are read.
# A unit elaborated alone keeps its interface ports unconnected.
# $(1) top, $(2) NAME=VALUE parameters, $(3) file list, $(4) macro model
# folder, $(5) output file
elab_dump = slang -q --allow-toplevel-iface-ports --top $(1) \
  $(addprefix -G,$(2)) -y $(4) -f $(3) --ast-json $(5)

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
# short of the GDS merge.  Some steps leave files that no rule names, so the
# flow runs one step at a time even when make pnr runs two units at once.
# $(1) flow configuration, $(2) design, $(3) netlist, $(4) work folder,
# $(5) threads
pnr_run = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) DESIGN_NAME=$(2) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(5) \
  $(abspath $(4))/logs/asap7/$(2)/base/6_report.log
# Equivalence and gate-level simulation
# ============================================================================

# ASAP7 RVT cells at the slow corner, as synth.tcl reads them, and the macros
ASAP7_DIR        = $(FLOW_HOME)/platforms/asap7
EQ_CELL_LIBS     = $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQ_MACRO_LIBS    = $(sort $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram*.lib $(ASAP7_DIR)/lib/NLDM/fakeregfile*.lib))
EQ_THREADS      := 4
EQ_MEMORY_GB    := 8

# Cell models for simulation; the tap, filler and decap cells are empty
GATE_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v

eq_empty        :=
eq_comma        := ,
eq_space        := $(eq_empty) $(eq_empty)
eq_quoted        = $(subst $(eq_space),$(eq_comma) ,$(strip $(foreach word,$(1),'$(word)')))

# Synthesis with the inner stages and the reference for the check.
# $(1) top, $(2) NAME=VALUE parameters, $(3) file list, $(4) constraints,
# $(5) output folder, $(6) threads
synth_proof_run = $(call synth_run,$(1),$(2),$(3),$(4),$(5),$(6)) \
  stages=$(5)/stages reference=$(5)/$(1).ref.v

# Reference of one unit of a routed layout, read as synth.tcl reads the RTL.
# $(1) top, $(2) NAME=VALUE parameters, $(3) file list, $(4) output file
eq_reference = gatesyn ref --top $(1) $(addprefix -G,$(2)) --ignore-assertions \
  $(addprefix --lib ,$(EQ_CELL_LIBS) $(EQ_MACRO_LIBS)) -f $(3) -o $(4) --findings $(4).findings

# Job file of one proof, run from its folder with every input one folder
# below.  The reference keeps the RTL's x as free values, so the netlist must
# match every value an x of the RTL can take.
# $(1) job file, $(2) reference, $(3) netlist, $(4) stages folder, $(5) top,
# $(6) wall-clock budget in seconds, $(7) name of the report and log
eq_job = printf '%s\n' \
  "input_paths:" \
  "  - ['$(2)', '$(2).boxes']" \
  "  - ['$(3)', '$(2).boxes']" \
  "verilog_design1_top: '$(5)'" \
  "verilog_design2_top: '$(5)'" \
  "liberty_files: [$(call eq_quoted,$(EQ_CELL_LIBS) $(EQ_MACRO_LIBS))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['$(4)']" \
  "report_json: $(7).json" \
  "log_file: $(7).log" \
  "threads: $(EQ_THREADS)" \
  "budget_rss_gb: $(EQ_MEMORY_GB)" \
  "budget_wall_s: $(6)" > $(1)

# Exit 0 is a proof, 1 a difference, 2 no answer and above that a refusal.
# $(1) run folder, $(2) job file
eq_run = cd "$$(realpath $(1))" && eqcheck --config $(2)

# The netlist starts from X in four states; cells and macros run without
# their timing.
# $(1) netlist, $(2) testbench file list, $(3) top, $(4) NAME=VALUE
# parameters, $(5) seed, $(6) status file, $(7) plusargs
gate_sim = $(SIM) $(SIM_FLAGS) -nospecify $(SIM_LIST_OPT) $(2) $(1) $(GATE_CELL_MODELS) \
  $(SIM_TOP_OPT) $(3) $(addprefix -G,$(4)) $(SIM_SEED_OPT) $(5) $(SIM_STATUS_OPT) $(6) $(7)
