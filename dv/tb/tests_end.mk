# ============================================================================
# tests_end.mk : tracking into the range ends, name.seed
# ============================================================================
DV_TESTS_END := \
  track_range_end.1 \
  track_end_phase.1 track_end_phase.2 \
  track_end_trained.1 \
  track_end_inward.1 track_end_inward.2 \
  track_floor_inward.1 track_floor_inward.2 \
  track_floor_restored.1 track_floor_restored.2
