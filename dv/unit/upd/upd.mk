# ============================================================================
# upd.mk : update controller testbench build and runs
# ============================================================================
# Run from the repository root: make -f dv/unit/upd/upd.mk test

UPD_BUILD   ?= build/upd
UPD_SIM     ?= verilator
UPD_SEED    ?= 1
UPD_TIMEOUT ?= 300
UPD_JOBS    ?= $(shell nproc)
UPD_CFLAGS  ?= -O2

UPD_TESTS := window timeout late_ack_retrain tail_then_request release_tail \
             verify_first swap_with_command hold_settle retrain_bound escalation \
             escalation_long_retrain store soak no_change broken_ack reset_mid zero_fields

UPD_RTL := rtl/pk_upd.v rtl/pk_upd_store.v rtl/pk_upd_set.v rtl/pk_upd_ctl.v
UPD_SVA := dv/sva/pk_upd_chk.sv
UPD_TB  := dv/unit/upd/tb_upd.cpp

ifndef SIM_VERILATE
include tools/flow.mk
endif

# ----------------------------------------------------------------------------
# Model build
# ----------------------------------------------------------------------------
UPD_OBJ := $(UPD_BUILD)/obj_$(UPD_SIM)
UPD_BIN := $(UPD_OBJ)/Vpk_upd

ifeq ($(UPD_SIM),verilator)
UPD_VERILATE := verilator
else ifeq ($(UPD_SIM),simulator)
UPD_VERILATE := $(SIM_VERILATE)
else
$(error upd.mk: UPD_SIM must be verilator or simulator, not $(UPD_SIM))
endif

UPD_FLAGS := --cc --exe --build -j $(UPD_JOBS) \
             --top-module pk_upd \
             --assert --x-assign unique --x-initial unique \
             -Irtl/include \
             -Mdir $(UPD_OBJ) -o Vpk_upd \
             -CFLAGS "$(UPD_CFLAGS)" \
             $(UPD_RTL) $(UPD_SVA) $(abspath $(UPD_TB))

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# Each test passes only by exiting 0, so a mismatch, an assertion or the
# time-out each fail it.
UPD_RESULTS := $(UPD_BUILD)/results
UPD_LOGS    := $(UPD_BUILD)/logs
UPD_STATUS  := $(addprefix $(UPD_RESULTS)/,$(addsuffix .status,$(UPD_TESTS)))
UPD_RUNARGS := +verilator+rand+reset+2 +verilator+seed+$(UPD_SEED) +seed=$(UPD_SEED)

.PHONY: test upd-build upd-run UPD_FORCE

test:
	@$(MAKE) -f dv/unit/upd/upd.mk --no-print-directory upd-build || \
	  { echo "0 passed, $(words $(UPD_TESTS)) failed"; exit 1; }
	@$(MAKE) -f dv/unit/upd/upd.mk --no-print-directory -j $(UPD_JOBS) upd-run

upd-build:
	@mkdir -p $(UPD_OBJ)
	$(UPD_VERILATE) $(UPD_FLAGS)

upd-run: $(UPD_STATUS)
	@pass=0; fail=0; \
	for status in $(UPD_STATUS); do \
	  if [ "$$(cat $$status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(UPD_RESULTS)/%.status: UPD_FORCE
	@mkdir -p $(UPD_RESULTS) $(UPD_LOGS)
	@rm -f $@
	@rc=0; \
	timeout --kill-after=10 $(UPD_TIMEOUT) $(UPD_BIN) +test=$* $(UPD_RUNARGS) > $(UPD_LOGS)/$*.log 2>&1 || rc=$$?; \
	case $$rc in \
	  0)   status=pass ;; \
	  124) status=timeout ;; \
	  *)   status=fail ;; \
	esac; \
	echo $$status > $@; \
	printf '%-8s %s\n' $$status $*

UPD_FORCE:
