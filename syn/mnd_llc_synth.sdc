# ============================================================================
# mnd_llc_synth.sdc : constraints for synthesis, before placement
# ============================================================================

# Port delays on a virtual clock, counted from the edge at the registers
set port_virtual_clock 1
source [file join [file dirname [info script]] mnd_llc.sdc]

# ============================================================================
# Reset tree
# ============================================================================

# Each reset stage register drives the reset of every register of its unit,
# thousands of loads. Before placement such a net is timed unbuffered, which
# no cell can drive in a cycle, so synthesis times data pins only. The layout
# reads mnd_llc.sdc without this exception and times the reset tree once it
# is buffered.
set reset_stages [get_cells -hierarchical {*stage_n_q*}]

set_false_path -from $reset_stages
