# ============================================================================
# coverage.mk : line, branch and cover-point coverage of the tests
# ============================================================================
# Run from the repository root: make -f dv/coverage.mk coverage

COV_BUILD   ?= build/cov
COV_LIMIT   ?= 90
COV_JOBS    ?= $(shell nproc)
COV_WAIVERS := dv/coverage_waivers.txt
COV_RTL     := $(wildcard rtl/*.v rtl/wrap/*.v)

include dv/checkers.mk

# The report reads the cover points of every checker that the build binds,
# and each must be in the data and hit. The test plan's own points are also
# counted on their own.
COV_SVA     := $(DV_CHECKERS)
COV_PLAN    := dv/sva/pk_cover_chk.sv

# The testbenches do not all save coverage, so a module bound into the top
# of each build saves the counts of a run when its model finishes.
COV_SAVE    = -DPK_COVERAGE_TOP=$(1) dv/coverage_save.sv $(abspath dv/coverage_save.cpp)
COV_FLAGS   := --coverage-line --coverage-user

# The coverage counters make the generated model several times slower to
# compile, so its fast code is built at -O1.
COV_OPT_FAST := -O1
COV_CFLAGS   := -std=c++17

# The instrumented model also runs slower, so each run gets a longer limit.
COV_TIMEOUT ?= 1800

# ----------------------------------------------------------------------------
# Runs of the coverage list
# ----------------------------------------------------------------------------
# The coverage list of dv/coverage_tests.mk is a subset of the top-level
# test list, on the full build, and each of its runs must be in that list.
# A soak run given a length there is shortened here only, by +soak=N.
include dv/coverage_tests.mk

cov_query = $(shell $(MAKE) -s --no-print-directory -f $(1) \
              --eval 'cov-print: ; @echo $$($(2))' cov-print 2>/dev/null)

COV_TOP_ALL    := $(call cov_query,dv/dv.mk,DV_TESTS)
COV_TOP_TESTS  := $(COV_TESTS)
COV_TOP_STRAY  := $(filter-out $(COV_TOP_ALL),$(COV_TOP_TESTS)) \
                  $(foreach run,$(COV_TOP_TESTS),\
                    $(if $(filter models %_alt %_min,$(basename $(run))),$(run)))
COV_TOP_ARGS   := $(foreach run,$(COV_TOP_TESTS),\
                    $(if $(COV_SOAK_$(run)),DV_ARGS_$(run)=+soak=$(COV_SOAK_$(run))))
COV_TOP_BIN    := $(COV_BUILD)/obj_verilator/Vtb

COV_DATA    := $(COV_BUILD)/data
COV_MERGED  := $(COV_BUILD)/merged.dat
COV_REPORT  := $(COV_BUILD)/report.txt

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
# Each unit makefile builds and runs its own tests in a folder here, with
# the coverage flags added to its Verilator command. The codec and
# alignment benches write their counts themselves.
COV_COD_TESTS := $(call cov_query,dv/unit/cod/cod.mk,COD_TESTS)
cov_cod_args   = $(foreach test,$(COV_COD_TESTS),COD_ARGS_$(test)="$(strip \
                   $(call cov_query,dv/unit/cod/cod.mk,COD_ARGS_$(test)) \
                   +cov=$(abspath $(COV_BUILD))/cod/data/$(1)-$(test).dat)")

.PHONY: coverage coverage-run coverage-top coverage-units coverage-merge

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
# The binaries are removed so that the Verilator build always runs and
# picks up a changed flag, which the build rule does not follow. Unchanged
# sources are not compiled again. A failed build leaves its runs failed. The
# instrumented objects serve no other build, so they skip the compiler cache.
coverage-top:
	@rm -rf $(COV_DATA) $(COV_BUILD)/results
	@rm -f $(COV_TOP_BIN)
	@mkdir -p $(COV_DATA)
	@test -n "$(COV_TOP_TESTS)" || { echo "coverage: no coverage list" >&2; exit 1; }
	@test -z "$(strip $(COV_TOP_STRAY))" || \
	  { echo "coverage: runs not in the full-build test list: $(strip $(COV_TOP_STRAY))" >&2; exit 1; }
	@$(MAKE) -f dv/dv.mk --no-print-directory DV_BUILD=$(COV_BUILD) DV_JOBS=$(COV_JOBS) \
	  DV_VFLAGS="$(COV_FLAGS) $(call COV_SAVE,pk_slice)" DV_CFLAGS="$(COV_CFLAGS)" \
	  DV_OPT_FAST=$(COV_OPT_FAST) OBJCACHE= \
	  $(COV_TOP_BIN) || true
	@PK_COVERAGE_DIR=$(abspath $(COV_DATA)) \
	  $(MAKE) -f dv/dv.mk --no-print-directory DV_BUILD=$(COV_BUILD) DV_JOBS=$(COV_JOBS) \
	  DV_TESTS="$(COV_TOP_TESTS)" DV_LONG="$(COV_LONG)" $(COV_TOP_ARGS) \
	  DV_TIMEOUT=$(COV_TIMEOUT) -j $(COV_JOBS) run || true

coverage-units:
	@rm -rf $(COV_BUILD)/aln/results $(COV_BUILD)/aln/logs $(COV_BUILD)/tim/results \
	  $(COV_BUILD)/tim/logs $(COV_BUILD)/upd/results \
	  $(COV_BUILD)/upd/data $(COV_BUILD)/cod/results $(COV_BUILD)/cod/data
	@mkdir -p $(COV_BUILD)/upd/data $(COV_BUILD)/cod/data
	@$(MAKE) -f dv/unit/aln/aln.mk --no-print-directory ALN_BUILD=$(COV_BUILD)/aln \
	  ALN_JOBS=$(COV_JOBS) ALN_CFLAGS=-O1 ALN_VFLAGS="$(COV_FLAGS)" aln-test || true
	@$(MAKE) -f dv/unit/tim/tim.mk --no-print-directory TIM_BUILD=$(COV_BUILD)/tim \
	  TIM_JOBS=$(COV_JOBS) TIM_CFLAGS=-O1 TIM_VFLAGS="$(COV_FLAGS)" tim-test || true
	@PK_COVERAGE_DIR=$(abspath $(COV_BUILD))/upd/data \
	  $(MAKE) -f dv/unit/upd/upd.mk --no-print-directory UPD_BUILD=$(COV_BUILD)/upd \
	  UPD_JOBS=$(COV_JOBS) UPD_CFLAGS=-O1 UPD_VERILATE="verilator $(COV_FLAGS) $(call COV_SAVE,pk_upd)" \
	  test || true
	@for code in house alt; do \
	  $(MAKE) -f dv/unit/cod/cod.mk --no-print-directory COD_BUILD=$(COV_BUILD)/cod \
	    COD_JOBS=$(COV_JOBS) COD_VERILATE="verilator $(COV_FLAGS)" \
	    $(call cov_cod_args,$$code) \
	    $(addprefix $(COV_BUILD)/cod/results/$$code-,$(addsuffix .status,$(COV_COD_TESTS))) \
	    || true; \
	done

# The top level and the units write to separate folders, so they run side
# by side and the unit builds stay off the end of the run. Each takes up to
# COV_JOBS jobs. The report gives the time of the whole run.
coverage-run:
	@mkdir -p $(COV_BUILD)
	@date +%s > $(COV_BUILD)/start
	@$(MAKE) -f dv/coverage.mk --no-print-directory -j 2 coverage-top coverage-units

# ----------------------------------------------------------------------------
# Merge
# ----------------------------------------------------------------------------
# Only passing runs add coverage. A run that did not pass fails the target,
# unless the known failures list it, and then it is left out. The counts of a run are found
# by its name in the data or log folder of its suite, one file for each model
# that the run built, and a passing run without them fails the target.
coverage-merge: coverage-run
	@data=; missing=0; \
	for status in $(COV_BUILD)/results/*.status $(COV_BUILD)/*/results/*.status; do \
	  [ -f $$status ] || continue; \
	  run=$$(basename $$status .status); suite=$$(dirname $$(dirname $$status)); \
	  found=$$(ls $$suite/data/$$run.dat $$suite/data/$$run.*.dat $$suite/logs/$$run.dat \
	    2>/dev/null | tr '\n' ' '); \
	  if [ "$$(cat $$status)" != pass ]; then \
	    if awk -v run="$$run" '$$1 == run { found = 1 } END { exit !found }' \
	         dv/tests/known_failures.txt; then \
	      echo "coverage: $$suite $$run left out, a known failure"; \
	    else \
	      echo "coverage: $$suite $$run did not pass"; missing=1; \
	    fi; \
	  elif [ -n "$$found" ]; then \
	    data="$$data $$found"; \
	  else \
	    echo "coverage: $$suite $$run wrote no coverage"; missing=1; \
	  fi; \
	done; \
	test -n "$$data" || { echo "coverage: no passing run wrote coverage" >&2; exit 1; }; \
	verilator_coverage --write $(COV_MERGED) $$data && test $$missing -eq 0
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-points \
	  $(COV_MERGED) > /dev/null

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# The report fails the target when the lines or branches of the whole RTL,
# or of any one unit (the files of one name prefix), are under the limit,
# or when a cover point of the test plan is missing or never hit.
coverage: coverage-merge
	@status=0; \
	python3 dv/coverage_report.py --waivers $(COV_WAIVERS) --limit $(COV_LIMIT) \
	  --uncovered $(COV_BUILD)/uncovered.txt --sva $(COV_SVA) --plan $(COV_PLAN) \
	  --rtl $(COV_RTL) --start $$(cat $(COV_BUILD)/start) \
	  -- $(COV_MERGED) > $(COV_REPORT) || status=$$?; \
	cat $(COV_REPORT); \
	exit $$status
