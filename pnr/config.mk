# ============================================================================
# config.mk : place and route settings for the layout flow
# ============================================================================

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(PNR_HOME)/..)

# ============================================================================
# Design
# ============================================================================

# The caller names the block and gives its synthesized netlist.
export DESIGN_NAME         ?= mnd_llc
export DESIGN_NICKNAME     ?= $(DESIGN_NAME)
export PLATFORM             = asap7

export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the netlist)
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(REPO_DIR)/syn/mnd_llc.sdc

# ============================================================================
# Macros
# ============================================================================

# Every macro the RAM wrappers can choose, so a netlist of any size links.
MACRO_NAMES := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
               fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
               fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
               fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY  = fakeram.* fakeregfile.*

# ============================================================================
# Corners
# ============================================================================

# The macros have one Liberty model each, so both corners share it.
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

# Most units are bound by their pins, not their cells, so each die is sized
# for its pins to take about 40 % of the pin tracks on M4 and M5. A trial of
# the port adapter at 40 % cell utilization filled every pin track and left
# router violations where the pins met the power straps.
UTILIZATION_mnd_slice          = 45
UTILIZATION_mnd_port_adapter   = 9
UTILIZATION_mnd_slice_router   = 1.1
UTILIZATION_mnd_mem_xbar       = 1.6
UTILIZATION_mnd_mem_port       = 5
UTILIZATION_mnd_maint_engine   = 20
UTILIZATION_mnd_regfile        = 10

export CORE_UTILIZATION  = $(UTILIZATION_$(DESIGN_NAME))
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.55

# Every macro has all its signal pins on one side edge, on M4, next to the
# ends of its own M4 supply stripes. Each pin must leave straight along its
# track, so nothing may crowd that edge. Where the M2 rails reach close to it,
# their via stacks to the M5 straps block M4 tracks, and in two port adapter
# runs the pins then met the stripe ends and left 447 and 1,019 router
# violations on M4. Rows and cells are therefore kept 10 um from the side
# edges of every macro, which leaves about 200 free M4 and M5 tracks for
# the pins.
export MACRO_PLACE_HALO  = 10 2
export MACRO_ROWS_HALO_X = 10

# The slice is bound by its macros. Its 16 data bank macros are stacked in
# walls with their pins towards the cells (macros.tcl), so the placer keeps
# the small macros near their logic between them, and the cells are placed
# closer together than in the pin-bound units.
ifeq ($(DESIGN_NAME),mnd_slice)
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macros.tcl
export PLACE_DENSITY       = 0.62
endif

# The port adapter's five register file macros are the tiles of one array
# and share its address pins. They are placed back to back in the middle of
# the core with their pins facing outwards (spine.tcl), so no pin edge faces
# another macro or the core edge, and vias are kept off their pin columns
# (pin_edges.tcl).
ifeq ($(DESIGN_NAME),mnd_port_adapter)
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/spine.tcl
export POST_PDN_TCL        = $(PNR_HOME)/pin_edges.tcl
endif

# ============================================================================
# Pins
# ============================================================================

export CORE_MARGIN       = 2

# The bank walls close the side edges of the slice to pins.
ifeq ($(DESIGN_NAME),mnd_slice)
export PLACE_PINS_ARGS   = -exclude left:* -exclude right:*
endif

# ============================================================================
# Reports
# ============================================================================

# The static IR drop analysis of the final report is left out. The power
# grid is the platform's own and is not part of the timing sign-off.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =

export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corners.tcl

# ============================================================================
# Timing repair
# ============================================================================

# Hold repair aims 20 ps past zero, because the wires still move the
# fast-corner hold slack of the output ports by a few ps after the last
# repair (the port adapter ended at -6.7 ps when repaired to zero). The last
# repair runs on the extracted wires of the detailed route (route_hold.tcl),
# because the estimate on global routes left router outputs 20 to 50 ps short
# of the margin.
export HOLD_SLACK_MARGIN    = 20
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)/route_hold.tcl

# The route step drops the flow's hold margin, so route_hold.tcl reads this
# copy of it
export ROUTE_HOLD_MARGIN     = $(HOLD_SLACK_MARGIN)
