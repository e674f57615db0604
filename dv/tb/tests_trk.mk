# ============================================================================
# tests_trk.mk : drift tracking tests, name.seed
# ============================================================================
DV_TESTS_TRK := \
  track_drift.1 track_drift.2 track_drift.3 \
  track_drift_max.1 \
  train_latency.1 \
  track_restore.1 \
  track_range.1 \
  track_wrap.1 \
  track_gap_step.1 \
  track_rl16.1 \
  track_flags_reset.1
