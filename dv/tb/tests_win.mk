# ============================================================================
# tests_win.mk : tracking-window cost and zero PHYUPD fields, name.seed
# ============================================================================
DV_TESTS_WIN := \
  update_cost_max.1 \
  update_cost_max_write.1 update_cost_max_write.2 \
  update_cost_settle.1 update_cost_settle.2 update_cost_settle.3 \
  update_timeout_zero.1 \
  update_deadline_zero.1 update_deadline_zero.2
