# ============================================================================
# units.mk : units of the layout build placed and routed alone
# ============================================================================

# Each unit takes the sizes of the layout build (two slices of 64 sets, one
# memory port). Units that appear several times are laid out once.
PNR_UNITS              := slice port_adapter slice_router mem_xbar mem_port \
                          maint_engine regfile

slice_TOP              := mnd_slice
slice_PARAMS           := NUM_SETS=64

port_adapter_TOP       := mnd_port_adapter
port_adapter_PARAMS    :=

slice_router_TOP       := mnd_slice_router
slice_router_PARAMS    := NUM_SLICES=2

mem_xbar_TOP           := mnd_mem_xbar
mem_xbar_PARAMS        := NUM_SLICES=2 NUM_MEM_PORTS=1

mem_port_TOP           := mnd_mem_port
mem_port_PARAMS        :=

maint_engine_TOP       := mnd_maint_engine
maint_engine_PARAMS    := NUM_SLICES=2

regfile_TOP            := mnd_regfile
regfile_PARAMS         := NUM_SLICES=2 NUM_SETS=64 NUM_MEM_PORTS=1
