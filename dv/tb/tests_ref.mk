# ============================================================================
# tests_ref.mk : slice refresh and hand-back tests, name.seed
# ============================================================================
DV_TESTS_REF := \
  ref_rules.1 ref_rules.2 ref_rules.3 ref_rules.4 ref_rules.5 ref_rules.6 \
  ref_rules.7 ref_rules.8 ref_rules.9 ref_rules.10 ref_rules.11 ref_rules.12 \
  ref_rules.13 ref_rules.14 ref_rules.15 ref_rules.16 \
  ref_short.1 ref_short.2 ref_short.3 ref_short.4 ref_short.5 ref_short.6 \
  ref_corner.1 ref_corner.2 ref_corner.3 ref_corner.4 ref_corner.5 \
  ref_phase.1 ref_phase.2 ref_phase.3 \
  ref_init_phase.1 ref_init_phase.2 ref_init_phase.3 ref_init_phase.4 \
  ref_init_phase.5 ref_init_phase.6 ref_init_phase.7 ref_init_phase.8
