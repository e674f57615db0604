# ============================================================================
# tests_hold.mk : tracker steps held across a retrain, name.seed
# ============================================================================
DV_TESTS_HOLD := \
  track_retrain_hold.1 track_retrain_hold.2
