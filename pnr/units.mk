# ============================================================================
# units.mk : units of the layout build placed and routed alone
# ============================================================================

# Each unit takes the parameters that mnd_llc passes it in the layout build
# (four ports, two slices of 64 sets, one memory port). Only the values that
# differ from the module's defaults are given. The four port adapters and the
# two slices are laid out once, at index 0, because their copies differ only
# in the index constant.
PNR_UNITS              := slice port_adapter slice_router mem_xbar mem_port \
                          maint_engine regfile

slice_TOP              := mnd_slice
slice_PARAMS           := NUM_SETS=64

# No size parameter
port_adapter_TOP       := mnd_port_adapter
port_adapter_PARAMS    :=

slice_router_TOP       := mnd_slice_router
slice_router_PARAMS    := NUM_SLICES=2

mem_xbar_TOP           := mnd_mem_xbar
mem_xbar_PARAMS        := NUM_SLICES=2 NUM_MEM_PORTS=1

mem_port_TOP           := mnd_mem_port
mem_port_PARAMS        := NUM_SLICES=2

maint_engine_TOP       := mnd_maint_engine
maint_engine_PARAMS    := NUM_SLICES=2

regfile_TOP            := mnd_regfile
regfile_PARAMS         := NUM_SLICES=2 NUM_SETS=64 NUM_MEM_PORTS=1
