# =============================================================================
# corner_report.tcl : slack per corner and unrouted nets of the routed unit
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
puts $report [format "%-6s %-6s %12s %12s" corner check worst total]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "%-6s %-6s %12.2f %12.2f" $corner $check $worst $total]
  }
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is counted as unrouted
set block    [ord::get_db_block]
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "nets %d unrouted %d" $nets $unrouted]
close $report
