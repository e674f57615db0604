# ============================================================================
# tests_acc.mk : training accuracy on noisy channels, name.seed
# ============================================================================
# Seed s of train_noise runs at noise level (s - 1) mod 8 of the test's list,
# 1.5 to 2.8 LSB. Seed s of train_offset_corner puts the corner on lane
# 7s mod 18.
DV_TESTS_ACC := \
  train_noise.1 train_noise.2 train_noise.3 train_noise.20 \
  train_noise.5 train_noise.6 train_noise.31 train_noise.24 \
  train_offset_corner.1 train_offset_corner.5 train_offset_corner.10 \
  train_offset_corner.79 train_offset_corner.106 train_offset_corner.109
