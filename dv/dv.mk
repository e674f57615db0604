# ============================================================================
# dv.mk : testbench builds and test runs
# ============================================================================
# Run from the repository root: make -f dv/dv.mk test

DV_TOP      ?= pk_slice
DV_FILELIST ?= rtl/pk_slice.f
DV_BUILD    ?= build/dv
DV_SIM      ?= verilator
DV_TIMEOUT  ?= 600
DV_JOBS     ?= $(shell nproc)
DV_CFLAGS   ?= -std=c++17
# Optimization of the model's clocked code and the harness (fast), of the
# code that runs once when a model is built (slow) and of the simulator
# library (global). A level given in DV_CFLAGS overrides all three. The
# second code table serves one short run, so its fast code is compiled at
# -O0.
DV_OPT_FAST     ?= -O1
DV_OPT_SLOW     ?= -O0
DV_OPT_GLOBAL   ?= -O2
DV_ALT_OPT_FAST ?= -O0
DV_VFLAGS   ?=
DV_TRACE    ?= 0

include tools/flow.mk
include dv/checkers.mk

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
DV_TB      := dv/tb
DV_MODELS  := $(DV_TB)/code.cpp $(DV_TB)/channel.cpp $(DV_TB)/dram.cpp
DV_SRCS    := $(DV_MODELS) \
              $(DV_TB)/apb.cpp $(DV_TB)/ctrl.cpp $(DV_TB)/harness.cpp \
              $(DV_TB)/tlm.cpp $(DV_TB)/tests.cpp $(DV_TB)/tests_upd.cpp \
              $(DV_TB)/tests_trk.cpp $(DV_TB)/tests_eye.cpp \
              $(DV_TB)/tests_reg.cpp $(DV_TB)/tests_cov.cpp \
              $(DV_TB)/tests_mut.cpp $(DV_TB)/tests_ref.cpp \
              $(DV_TB)/tests_hold.cpp $(DV_TB)/tests_cfg.cpp \
              $(DV_TB)/tests_win.cpp $(DV_TB)/tests_end.cpp \
              $(DV_TB)/tests_acc.cpp $(DV_TB)/main.cpp
DV_HDRS    := $(wildcard $(DV_TB)/*.h) sw/pk_regs.h
DV_SVA     := $(DV_CHECKERS)
DV_RTL     := $(wildcard rtl/*.v rtl/wrap/*.v rtl/include/*.vh) $(DV_FILELIST)

# The second code table replaces the include file in a build of its own.
DV_ALT_DIR := dv/tests/cases/alt_code
DV_ALT_VH  := $(DV_ALT_DIR)/pk_code.vh

# ----------------------------------------------------------------------------
# Test list, name.seed
# ----------------------------------------------------------------------------
include dv/tb/tests_upd.mk
include dv/tb/tests_trk.mk
include dv/tb/tests_eye.mk
include dv/tb/tests_reg.mk
include dv/tb/tests_cov.mk
include dv/tb/tests_mut.mk
include dv/tb/tests_ref.mk
include dv/tb/tests_hold.mk
include dv/tb/tests_cfg.mk
include dv/tb/tests_win.mk
include dv/tb/tests_end.mk
include dv/tb/tests_acc.mk

DV_TESTS ?= \
  models.1 \
  smoke.1 \
  codec_exhaustive.1 \
  codec_exhaustive_alt.1 \
  align_positions.1 \
  traffic.1 traffic.2 traffic.3 \
  errors_exact.1 \
  reset_mid_traffic.1 \
  random_init.11 random_init.12 random_init.13 \
  min_wrlat.1 \
  edc_busy.1 \
  train_accuracy.1 train_accuracy.2 train_accuracy.3 train_accuracy.4 \
  train_accuracy.5 train_accuracy.6 train_accuracy.7 train_accuracy.8 \
  train_accuracy.9 train_accuracy.10 train_accuracy.11 train_accuracy.12 \
  train_accuracy.13 train_accuracy.14 train_accuracy.15 train_accuracy.16 \
  dead_lane.1 \
  train_restart.1 \
  refresh_during_training.1 \
  write_wrap.1 \
  $(DV_TESTS_UPD) \
  $(DV_TESTS_TRK) \
  $(DV_TESTS_EYE) \
  $(DV_TESTS_REG) \
  $(DV_TESTS_COV) \
  $(DV_TESTS_MUT) \
  $(DV_TESTS_REF) \
  $(DV_TESTS_HOLD) \
  $(DV_TESTS_CFG) \
  $(DV_TESTS_WIN) \
  $(DV_TESTS_END) \
  $(DV_TESTS_ACC)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# Flops and memories start from random values, so no test relies on an
# initial value that the RTL does not reset.
ifeq ($(DV_SIM),verilator)
DV_VERILATE := verilator
else ifeq ($(DV_SIM),simulator)
DV_VERILATE := $(SIM_VERILATE)
else
$(error dv.mk: DV_SIM must be verilator or simulator, not $(DV_SIM))
endif

DV_OBJ     := $(DV_BUILD)/obj_$(DV_SIM)
DV_ALT_OBJ := $(DV_BUILD)/obj_$(DV_SIM)_alt
DV_BIN     := $(DV_OBJ)/Vtb
DV_ALT_BIN := $(DV_ALT_OBJ)/Vtb
DV_MIN_OBJ := $(DV_BUILD)/obj_$(DV_SIM)_min
DV_MIN_BIN := $(DV_MIN_OBJ)/Vtb
DV_MODEL_BIN := $(DV_BUILD)/model_test

DV_INCS    := -I$(abspath $(DV_TB)) -I$(abspath sw)

# The full and the minimal build compile the harness alike, so with a
# compiler cache its objects are compiled once. A caller may name its own
# cache or none (OBJCACHE empty).
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(abspath build/ccache)
endif

# $(call dv_verilate,OBJ_DIR,EXTRA_FLAGS)
dv_verilate = $(DV_VERILATE) --cc --exe --build -j $(DV_JOBS) \
  --top-module $(DV_TOP) \
  --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -Mdir $(1) -o Vtb \
  -MAKEFLAGS "OPT_FAST=$(DV_OPT_FAST) OPT_SLOW=$(DV_OPT_SLOW) OPT_GLOBAL=$(DV_OPT_GLOBAL)" \
  -CFLAGS "$(DV_CFLAGS) $(DV_INCS)" \
  $(if $(filter 1,$(DV_TRACE)),--trace-fst,) \
  $(2) lint/verilator.vlt -F $(DV_FILELIST) \
  $(DV_SVA) $(abspath $(DV_SRCS)) $(DV_VFLAGS)

# The generated makefile does not follow the testbench headers, so the
# testbench objects are removed before every build.
DV_TB_OBJS = $(notdir $(DV_SRCS:.cpp=.o))

$(DV_BIN): $(DV_RTL) $(DV_SVA) $(DV_SRCS) $(DV_HDRS)
	@mkdir -p $(DV_OBJ)
	@rm -f $(addprefix $(DV_OBJ)/,$(DV_TB_OBJS))
	$(call dv_verilate,$(DV_OBJ),) > $(DV_BUILD)/build_$(DV_SIM).log 2>&1 || \
	  { tail -n 40 $(DV_BUILD)/build_$(DV_SIM).log; exit 1; }

$(DV_ALT_BIN): DV_OPT_FAST = $(DV_ALT_OPT_FAST)
$(DV_ALT_BIN): $(DV_RTL) $(DV_SVA) $(DV_SRCS) $(DV_HDRS) $(DV_ALT_VH)
	@mkdir -p $(DV_ALT_OBJ)
	@rm -f $(addprefix $(DV_ALT_OBJ)/,$(DV_TB_OBJS))
	$(call dv_verilate,$(DV_ALT_OBJ),+incdir+$(DV_ALT_DIR)) \
	  > $(DV_BUILD)/build_$(DV_SIM)_alt.log 2>&1 || \
	  { tail -n 40 $(DV_BUILD)/build_$(DV_SIM)_alt.log; exit 1; }

# Minimal build, eye scanner and tracker left out. It starts after the full
# build, so that its harness objects come from the cache.
$(DV_MIN_BIN): $(DV_RTL) $(DV_SVA) $(DV_SRCS) $(DV_HDRS) | $(DV_BIN)
	@mkdir -p $(DV_MIN_OBJ)
	@rm -f $(addprefix $(DV_MIN_OBJ)/,$(DV_TB_OBJS))
	$(call dv_verilate,$(DV_MIN_OBJ),-GPK_EYESCAN_EN=0 -GPK_TRACKER_EN=0) \
	  > $(DV_BUILD)/build_$(DV_SIM)_min.log 2>&1 || \
	  { tail -n 40 $(DV_BUILD)/build_$(DV_SIM)_min.log; exit 1; }

$(DV_MODEL_BIN): $(DV_MODELS) $(DV_TB)/tlm.cpp $(DV_TB)/model_test.cpp $(DV_HDRS)
	@mkdir -p $(DV_BUILD)
	$(CXX) $(DV_OPT_FAST) $(DV_CFLAGS) $(DV_INCS) -o $@ $(DV_MODELS) $(DV_TB)/tlm.cpp \
	  $(DV_TB)/model_test.cpp

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# Each run writes its log and a status file holding pass, fail or timeout,
# and the summary line counts the files. A run passes only by exiting 0, so
# an error, an assertion or the harness's cycle watchdog each fail it. A
# binary that did not build leaves its runs failed.
DV_RESULTS := $(DV_BUILD)/results
DV_LOGS    := $(DV_BUILD)/logs
DV_STATUS  := $(addprefix $(DV_RESULTS)/,$(addsuffix .status,$(DV_TESTS)))

# The longest runs start first, so that a parallel run does not end on one
# of them. The rest keep the order of the list. Coverage gives its own order
# of its own list (COV_LONG).
DV_LONG    ?= eye_scan.1 eye_scan.2 eye_scan_abort.1 track_drift.1 both_eyes_closed.1 \
              track_drift.2 track_drift.3 eye_scan_settle.1 train_latency.1 \
              track_range.1 aggressor_victim.1 eye_scan_refresh.1 eye_scan_training.1 \
              eye_scan_denied.1 track_retrain_hold.1 track_retrain_hold.2 \
              update_cost_rl16.1 eye_scan_command.1 update_cost.1 track_drift_max.1 \
              eye_scan_low_phase.1 eye_scan_in_gap.1 dead_lane_alarm.1 train_restart.1 \
              track_restore.1 escalation.1 escalation_long_retrain_log0.1 \
              escalation_long_retrain_log9.1 probe_in_delay.1 track_wrap.1 \
              probe_then_rdtr.1 gap_last_restore.1 track_config_change.1 \
              track_config_change.2 track_config_change.3
DV_ORDER   := $(addprefix $(DV_RESULTS)/,$(addsuffix .status, \
                $(foreach run,$(DV_LONG),$(filter $(run),$(DV_TESTS))) \
                $(filter-out $(DV_LONG),$(DV_TESTS))))

dv_name = $(basename $(1))
dv_seed = $(patsubst .%,%,$(suffix $(1)))
dv_bin  = $(if $(filter %_alt,$(call dv_name,$(1))),$(DV_ALT_BIN), \
  $(if $(filter %_min,$(call dv_name,$(1))),$(DV_MIN_BIN),$(DV_BIN)))
dv_env  = $(if $(filter %_alt,$(call dv_name,$(1))),env PK_CODE_VH=$(abspath $(DV_ALT_VH)),)
# A run may take plusargs of its own from DV_ARGS_name.seed, which the test
# list here never sets. Coverage uses them to shorten its soak runs.
dv_cmd  = $(if $(filter models,$(call dv_name,$(1))),$(DV_MODEL_BIN), \
  $(call dv_env,$(1)) $(call dv_bin,$(1)) +test=$(call dv_name,$(1)) \
  +verilator+rand+reset+2 +verilator+seed+$(call dv_seed,$(1)) +seed=$(call dv_seed,$(1)) \
  $(DV_ARGS_$(1)))

.PHONY: test build build-listed run FORCE

test:
	@mkdir -p $(DV_BUILD)
	@rm -rf $(DV_RESULTS)
	@$(MAKE) -f dv/dv.mk --no-print-directory -k -j $(DV_JOBS) build || true
	@$(MAKE) -f dv/dv.mk --no-print-directory -j $(DV_JOBS) run

build: $(DV_BIN) $(DV_ALT_BIN) $(DV_MIN_BIN) $(DV_MODEL_BIN)

# Only the binaries that the listed runs need, for a mutant's single run
build-listed: $(sort $(foreach run,$(DV_TESTS),$(if $(filter models,$(call dv_name,$(run))),$(DV_MODEL_BIN),$(call dv_bin,$(run)))))

# A failing run listed in the known-failures file is reported and counted as
# failed, but does not fail the target. Every entry there gives its reason.
DV_KNOWN := dv/tests/known_failures.txt

run: $(DV_ORDER)
	@pass=0; fail=0; new=0; \
	for status in $(DV_STATUS); do \
	  run=$$(basename $$status .status); \
	  if [ "$$(cat $$status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	    if grep -q "^$$run " $(DV_KNOWN) 2>/dev/null; then echo "known failure: $$run"; \
	    else echo "new failure: $$run"; new=$$((new + 1)); fi; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$new -eq 0

$(DV_RESULTS)/%.status: FORCE
	@mkdir -p $(DV_RESULTS) $(DV_LOGS)
	@rm -f $@
	@rc=0; start=$$(date +%s); \
	timeout --kill-after=10 $(DV_TIMEOUT) $(call dv_cmd,$*) > $(DV_LOGS)/$*.log 2>&1 || rc=$$?; \
	case $$rc in \
	  0)   status=pass ;; \
	  124) status=timeout ;; \
	  *)   status=fail ;; \
	esac; \
	echo $$status > $@; \
	printf '%-8s %-28s %-8s %5s s\n' $$status $(call dv_name,$*) "seed $(call dv_seed,$*)" \
	  $$(( $$(date +%s) - start ))

FORCE:
