# ============================================================================
# hold.tcl : hold repair past the default buffer cap
# ============================================================================

# Every input port has a minimum delay of 50 ps, but the unit's own clock tree
# reaches its registers some 130 ps after the clock port, so each input to
# register path needs about 80 ps of padding. On the units bound by their pins
# that takes more buffers than the 20 % of the cell count that hold repair adds
# by default, and the repair stops with violations left.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
