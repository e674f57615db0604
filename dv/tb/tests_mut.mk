# ============================================================================
# tests_mut.mk : tracker tests for single-line faults, name.seed
# ============================================================================
DV_TESTS_MUT := \
  rollback_read_phase.1 \
  reset_after_swap.1 \
  tracker_fifo.1
