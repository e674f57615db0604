# ============================================================================
# checkers.mk : checker sources of the top-level builds and lint
# ============================================================================
# Included by the top Makefile, dv/dv.mk and dv/coverage.mk.

# Every checker and every simulation copy of a formal property is bound in
# every build. A bind whose target module is not elaborated (the eye scanner
# and the tracker in the minimal build) is left out by Verilator and slang
# alike, so one list serves all builds.
DV_CHECKERS := $(sort $(wildcard dv/sva/*.sv)) $(sort $(wildcard dv/formal/*_prop_sva.sv))
