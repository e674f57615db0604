# ============================================================================
# tim.mk : timing lane testbench build and runs
# ============================================================================
# Run from the repository root: make -f dv/unit/tim/tim.mk tim-test

TIM_BUILD   ?= build/tim
TIM_SIM     ?= verilator
TIM_SEED    ?= 1
TIM_TIMEOUT ?= 300
TIM_JOBS    ?= $(shell nproc)
TIM_CFLAGS  ?= -O2
TIM_VFLAGS  ?=

TIM_TESTS := centre

TIM_RTL := rtl/pk_tim_lane.v
TIM_SVA := dv/sva/pk_tim_chk.sv
TIM_TB  := dv/unit/tim/tb_tim.cpp

ifndef SIM_VERILATE
include tools/flow.mk
endif

# ----------------------------------------------------------------------------
# Model build
# ----------------------------------------------------------------------------
TIM_OBJ := $(TIM_BUILD)/obj_$(TIM_SIM)
TIM_BIN := $(TIM_OBJ)/Vpk_tim_lane

ifeq ($(TIM_SIM),verilator)
TIM_VERILATE := verilator
else ifeq ($(TIM_SIM),simulator)
TIM_VERILATE := $(SIM_VERILATE)
else
$(error tim.mk: TIM_SIM must be verilator or simulator, not $(TIM_SIM))
endif

TIM_FLAGS := --cc --exe --build -j $(TIM_JOBS) \
             --top-module pk_tim_lane \
             --assert --x-assign unique --x-initial unique \
             -Irtl/include \
             -Mdir $(TIM_OBJ) -o Vpk_tim_lane \
             -CFLAGS "$(TIM_CFLAGS)" \
             $(TIM_RTL) $(TIM_SVA) $(abspath $(TIM_TB)) $(TIM_VFLAGS)

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# A run passes only by exiting 0, so a mismatch, an assertion or the
# time-out each fail it.
TIM_RESULTS := $(TIM_BUILD)/results
TIM_LOGS    := $(TIM_BUILD)/logs
TIM_STATUS  := $(addprefix $(TIM_RESULTS)/,$(addsuffix .status,$(TIM_TESTS)))
TIM_RUNARGS  = +verilator+rand+reset+2 +verilator+seed+$(TIM_SEED) +seed=$(TIM_SEED) \
               +coverage=$(TIM_LOGS)/$*.dat

.PHONY: tim-test tim-build tim-run TIM_FORCE

tim-test:
	@$(MAKE) -f dv/unit/tim/tim.mk --no-print-directory tim-build || \
	  { echo "0 passed, $(words $(TIM_TESTS)) failed"; exit 1; }
	@$(MAKE) -f dv/unit/tim/tim.mk --no-print-directory -j $(TIM_JOBS) tim-run

tim-build:
	@mkdir -p $(TIM_OBJ)
	$(TIM_VERILATE) $(TIM_FLAGS)

tim-run: $(TIM_STATUS)
	@pass=0; fail=0; \
	for status in $(TIM_STATUS); do \
	  if [ "$$(cat $$status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(TIM_RESULTS)/%.status: TIM_FORCE
	@mkdir -p $(TIM_RESULTS) $(TIM_LOGS)
	@rm -f $@
	@rc=0; \
	timeout --kill-after=10 $(TIM_TIMEOUT) $(TIM_BIN) +test=$* $(TIM_RUNARGS) > $(TIM_LOGS)/$*.log 2>&1 || rc=$$?; \
	case $$rc in \
	  0)   status=pass ;; \
	  124) status=timeout ;; \
	  *)   status=fail ;; \
	esac; \
	echo $$status > $@; \
	printf '%-8s %s\n' $$status $*

TIM_FORCE:
