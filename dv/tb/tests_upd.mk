# ============================================================================
# tests_upd.mk : update, retrain and monitor tests, name.seed
# ============================================================================
DV_TESTS_UPD := \
  update_cost.1 \
  update_cost_rl16.1 \
  update_timeout.1 \
  update_denied.1 \
  late_ack_withdrawn.1 \
  rollback_once.1 \
  monitor_exact.1 monitor_exact.2 \
  monitor_saturate.1 \
  monitor_ends.1 \
  alarm_retrain.1 \
  alarm_mid_update.1 \
  alarm_in_denial.1 \
  retrain_window_clear.1 \
  dead_lane_alarm.1 \
  escalation_long_retrain_log0.1 \
  escalation_long_retrain_log9.1 \
  escalation.1 \
  escalation_idle_link.1 \
  retrain_refresh.1 \
  retrain_drain.1 \
  probe_in_delay.1 \
  gap_last_restore.1 \
  probe_then_rdtr.1 \
  update_deadline.1 \
  update_refresh.1 \
  update_refresh_verify.1 \
  bad_override_alarm.1 \
  both_eyes_closed.1 \
  train_min.1 \
  traffic_min.1 \
  update_min.1 \
  monitor_exact_min.1 \
  alarm_retrain_min.1 \
  absent_units_min.1
