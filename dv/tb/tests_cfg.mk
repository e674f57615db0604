# ============================================================================
# tests_cfg.mk : tracker settings changed in operation, name.seed
# ============================================================================
DV_TESTS_CFG := \
  track_config_change.1 track_config_change.2 track_config_change.3
