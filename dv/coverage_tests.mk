# ============================================================================
# coverage_tests.mk : coverage list and its shortened soak runs
# ============================================================================
# Included by dv/coverage.mk. Every run here is also in the test list of
# dv/dv.mk, where it runs at full length with every checker bound.

# ----------------------------------------------------------------------------
# Coverage list, name.seed
# ----------------------------------------------------------------------------
# Each run hits lines, branches or cover points that the others miss. The
# eye-scan runs close the scanner's start, settle and abort paths, and
# monitor_exact, monitor_saturate, alarm_retrain and both_eyes_closed the
# monitor checker's cover points.
COV_TESTS := \
  smoke.1 \
  reg_access.1 \
  reg_reset.3 reg_reset.5 reg_reset.6 \
  random_init.11 \
  train_all_dead.1 \
  update_timeout.1 \
  update_deadline.1 \
  update_deadline_write.1 \
  cmd_in_training.1 \
  late_ack_withdrawn.1 \
  alarm_mid_update.1 \
  alarm_retrain.1 \
  monitor_exact.1 \
  monitor_saturate.1 \
  update_refresh_verify.1 \
  retrain_drain.1 \
  gap_last_restore.1 \
  bad_override_alarm.1 \
  track_rl16.1 \
  track_range.1 \
  track_retrain_hold.1 \
  escalation.1 \
  both_eyes_closed.1 \
  eye_scan_settle.1 \
  eye_scan_abort.1 \
  eye_scan_training.1 \
  eye_scan_denied.1 \
  eye_scan_dead_lane.1 \
  eye_scan_late_dead.1 \
  eye_scan_abort_point.1 \
  eye_scan_ref_end.1

# ----------------------------------------------------------------------------
# Shortened soaks, in the test's own unit
# ----------------------------------------------------------------------------
COV_SOAK_both_eyes_closed.1 := 100000

# ----------------------------------------------------------------------------
# Long runs first, by their time on the instrumented model
# ----------------------------------------------------------------------------
COV_LONG := \
  track_range.1 eye_scan_settle.1 eye_scan_abort.1 eye_scan_training.1 \
  eye_scan_denied.1 track_rl16.1 both_eyes_closed.1 track_retrain_hold.1 escalation.1 \
  eye_scan_dead_lane.1 bad_override_alarm.1 retrain_drain.1 gap_last_restore.1 \
  update_refresh_verify.1 alarm_retrain.1 monitor_exact.1
