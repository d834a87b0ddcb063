# =============================================================================
# corner_report.tcl : setup and hold slack of the routed unit per corner
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report [format "%-6s %-6s %12s %12s" corner check worst total]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "%-6s %-6s %12.2f %12.2f" $corner $check $worst $total]
  }
}
close $report
