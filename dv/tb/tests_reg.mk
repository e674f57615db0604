# ============================================================================
# tests_reg.mk : register, reset state and termination tests, name.seed
# ============================================================================
# reg_reset runs on several seeds because the random state at power-on
# differs with the seed.
DV_TESTS_REG := \
  reg_reset.1 reg_reset.2 reg_reset.3 reg_reset.4 reg_reset.5 reg_reset.6 \
  latency_reset.1 \
  reg_access.1 \
  reg_term.1 \
  cmd_in_training.1 \
  cmd_in_late_step.1 \
  wrdata_rule.1
