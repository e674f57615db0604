# ============================================================================
# tests_acc.mk : training accuracy on noisy channels, name.seed
# ============================================================================
# Seed s runs at noise level (s - 1) mod 8 of the test's list, 1.5 to 2.8 LSB.
DV_TESTS_ACC := \
  train_noise.1 train_noise.2 train_noise.3 train_noise.20 \
  train_noise.5 train_noise.6 train_noise.31 train_noise.24
