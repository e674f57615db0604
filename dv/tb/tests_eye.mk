# ============================================================================
# tests_eye.mk : eye scan and pattern tests, name.seed
# ============================================================================
DV_TESTS_EYE := \
  eye_scan.1 eye_scan.2 \
  eye_scan_abort.1 \
  eye_scan_denied.1 \
  eye_scan_dead_lane.1 \
  eye_scan_training.1 \
  aggressor_victim.1
