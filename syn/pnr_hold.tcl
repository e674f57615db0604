# ============================================================================
# pnr_hold.tcl : hold repair of a unit's ports after the clock tree
# ============================================================================

# A unit laid out alone takes every input port 30 ps after the edge, against
# flops behind its own clock tree, so thousands of ports miss hold and the
# flow's repair stops at its buffer limit. Repair runs again here with a
# higher limit, and the cells are legalized after it. Hold cells keep the
# setup margin of the flow's own repairs.
set setup_margin 0
if {[info exists ::env(SETUP_SLACK_MARGIN)] && $::env(SETUP_SLACK_MARGIN) ne ""} {
  set setup_margin $::env(SETUP_SLACK_MARGIN)
}
repair_timing -hold -hold_margin 0 -setup_margin $setup_margin -max_buffer_percent 60
detailed_placement
check_placement -verbose
