# ============================================================================
# pnr_corners.tcl : worst setup and hold path at every corner
# ============================================================================

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
file delete -force $report

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $report a]
    puts $channel "corner $corner delay $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1 >> $report
    report_checks -path_delay $delay -corner $corner -digits 2 >> $report
  }
}
