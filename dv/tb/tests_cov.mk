# ============================================================================
# tests_cov.mk : eye-scan and update-window corner tests, name.seed
# ============================================================================
DV_TESTS_COV := \
  eye_scan_command.1 \
  eye_scan_late_dead.1 \
  update_deadline_write.1 \
  eye_scan_abort_point.1 \
  eye_scan_settle.1 \
  eye_scan_low_phase.1 \
  eye_scan_refresh.1 \
  train_all_dead.1 \
  eye_scan_ref_end.1 \
  retrain_in_gap.1 \
  eye_scan_in_gap.1 \
  cmd_in_init_step.1 \
  restore_refresh.1 \
  cmd_in_tracker_gap.1 \
  eye_scan_abort_wait.1 \
  eye_scan_restart.1
