# ============================================================================
# corners.tcl : setup and hold slack at each corner
# ============================================================================

set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report_file [format "%-8s %-6s %12s %14s" corner check worst_ps total_ps]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack $min_max -corner $corner]
    set total [total_negative_slack $min_max -corner $corner]
    puts $report_file [format "%-8s %-6s %12.1f %14.1f" $corner $check $worst $total]
  }
}
close $report_file

# Worst paths
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay min_max -group_path_count 3 \
    -fields {slew capacitance fanout} -digits 1 \
    > $::env(REPORTS_DIR)/6_paths_$corner.rpt
}
