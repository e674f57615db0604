# ============================================================================
# coverage_tests.mk : coverage list and its shortened soak runs
# ============================================================================
# Included by dv/coverage.mk. Every run here is also in the test list of
# dv/dv.mk, where it runs at full length with every checker bound.

# ----------------------------------------------------------------------------
# Coverage list, name.seed
# ----------------------------------------------------------------------------
# Chosen from single runs on the instrumented build with every checker bound,
# merged with the unit testbenches, cheapest run first for the points still
# missing. A run whose points the others all reach was then taken out.
# track_range alone reaches a threshold at its range end, and cmd_in_init_step
# a controller command among the mode-register writes of step 1.
# cmd_in_late_step reaches the sequencer's drain after an abandoned training
# step and eye_scan_restart the drain after an abandoned scan.
# eye_scan_abort_wait reaches the eye scanner's settle wait. monitor_ends adds
# no point of its own. It is kept so that the monitor's saturated bucket and a
# clear among events are reached by two runs, monitor_saturate and
# monitor_ends. The two escalation_long_retrain runs are left out. Each takes
# about 70 s on the instrumented model, and merged with this list they reach
# no line, branch or cover point that it misses.
# wrdata_rule alone breaks the write-data rule, which the sequencer
# checker's cover points need.
COV_TESTS := \
  train_all_dead.1 \
  reg_access.1 \
  random_init.11 \
  ref_phase.1 \
  ref_short.1 \
  update_deadline.1 \
  late_ack_withdrawn.1 \
  alarm_mid_update.1 \
  monitor_saturate.1 \
  monitor_ends.1 \
  bad_override_alarm.1 \
  cmd_in_init_step.1 \
  cmd_in_late_step.1 \
  wrdata_rule.1 \
  track_retrain_hold.1 \
  track_range.1 \
  eye_scan_abort_point.1 \
  eye_scan_dead_lane.1 \
  eye_scan_denied.1 \
  eye_scan_abort_wait.1 \
  eye_scan_restart.1

# ----------------------------------------------------------------------------
# Shortened soaks, in the test's own unit
# ----------------------------------------------------------------------------
COV_SOAK_eye_scan_denied.1 := 4

# ----------------------------------------------------------------------------
# Long runs first, by their processor time on the instrumented model
# ----------------------------------------------------------------------------
COV_LONG := \
  track_range.1 eye_scan_denied.1 track_retrain_hold.1 bad_override_alarm.1 \
  eye_scan_dead_lane.1 ref_short.1 eye_scan_abort_point.1 alarm_mid_update.1 \
  late_ack_withdrawn.1 cmd_in_late_step.1 eye_scan_abort_wait.1 \
  cmd_in_init_step.1
