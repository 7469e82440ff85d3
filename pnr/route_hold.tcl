# ============================================================================
# route_hold.tcl : hold repair on the extracted wires of the detailed route
# ============================================================================

# The estimate on global routes overstates the resistance of long wires (a
# 246 um pin wire of the router took 266 ps there and 98 ps extracted), so an
# end that met the hold margin before detailed routing can miss hold on the
# routed wires. Hold is repaired once more on the extracted wires, the new
# cells are placed, and the router completes their nets around the wires
# already drawn, with the arguments of the main route.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
read_spef $::env(RESULTS_DIR)/5_2_route_hold.spef

repair_timing -hold -hold_margin $::env(ROUTE_HOLD_MARGIN) -verbose
detailed_placement
check_placement

detailed_route {*}$::all_args
