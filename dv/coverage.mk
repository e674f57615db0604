# ============================================================================
# coverage.mk : line, branch and cover-point coverage of the tests
# ============================================================================
# Run from the repository root: make -f dv/coverage.mk coverage

COV_BUILD   ?= build/cov
COV_LIMIT   ?= 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_RTL     := $(wildcard rtl/*.v rtl/wrap/*.v)

# The build binds the checkers of the test build and no others, so that
# every run checks what it checks in the test target. Cover points are
# listed from the sources of every checker, so the report also names those
# of checkers that the build leaves out.
COV_SVA     := $(wildcard dv/sva/*.sv)

# The testbench does not save coverage, so a module bound into the top
# level saves the counts of each run when its model finishes.
COV_VFLAGS  := --coverage-line --coverage-user \
               dv/coverage_save.sv $(abspath dv/coverage_save.cpp)

# The model's own optimization levels are kept, because the function that
# registers the coverage points keeps the compiler busy for over half an
# hour at -O2.
COV_CFLAGS  := -std=c++17

COV_DATA    := $(COV_BUILD)/data
COV_MERGED  := $(COV_BUILD)/merged.dat
COV_REPORT  := $(COV_BUILD)/report.txt

.PHONY: coverage coverage-run coverage-merge

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
# The committed test list runs in a build of its own, and every run writes
# its counts into the data folder. The binaries are removed so that the
# Verilator build always runs and picks up a changed flag, which the build
# rule does not follow. Unchanged sources are not compiled again.
coverage-run:
	@rm -rf $(COV_DATA) $(COV_BUILD)/annotated $(COV_MERGED) $(COV_REPORT)
	@rm -f $(COV_BUILD)/obj_*/Vtb
	@mkdir -p $(COV_DATA)
	@PK_COVERAGE_DIR=$(abspath $(COV_DATA)) \
	  $(MAKE) -f dv/dv.mk --no-print-directory DV_BUILD=$(COV_BUILD) \
	  DV_VFLAGS="$(COV_VFLAGS)" DV_CFLAGS="$(COV_CFLAGS)" test || true

# ----------------------------------------------------------------------------
# Merge
# ----------------------------------------------------------------------------
# A failing run is left out, so only passing tests add coverage.
coverage-merge: coverage-run
	@data=; \
	for status in $(COV_BUILD)/results/*.status; do \
	  run=$$(basename $$status .status); \
	  if [ "$$(cat $$status)" != pass ]; then \
	    echo "coverage: $$run left out, it did not pass"; \
	  elif [ -f $(COV_DATA)/$$run.dat ]; then \
	    data="$$data $(COV_DATA)/$$run.dat"; \
	  else \
	    echo "coverage: $$run wrote no coverage"; \
	  fi; \
	done; \
	test -n "$$data" || { echo "coverage: no passing run wrote coverage" >&2; exit 1; }; \
	verilator_coverage --write $(COV_MERGED) $$data
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-points \
	  $(COV_MERGED) > /dev/null

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# The report fails the target when lines or branches are under the limit.
coverage: coverage-merge
	@status=0; \
	python3 dv/coverage_report.py --waivers $(COV_WAIVERS) --limit $(COV_LIMIT) \
	  --uncovered $(COV_BUILD)/uncovered.txt --sva $(COV_SVA) --rtl $(COV_RTL) \
	  -- $(COV_MERGED) > $(COV_REPORT) || status=$$?; \
	cat $(COV_REPORT); \
	exit $$status
