# ============================================================================
# pnr_corners.tcl : routing state and worst paths at every corner
# ============================================================================

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
file delete -force $report

# Routing state
set channel [open $report w]
puts $channel "routed [expr {[design_is_routed] ? "all" : "incomplete"}]"
close $channel

# Worst setup and hold path
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $report a]
    puts $channel "corner $corner delay $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1 >> $report
    report_checks -path_delay $delay -corner $corner -digits 2 >> $report
  }
}
