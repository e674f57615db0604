# ============================================================================
# aln.mk : alignment unit testbench build and runs
# ============================================================================
# Run from the repository root: make -f dv/unit/aln/aln.mk aln-test

ALN_BUILD   ?= build/aln
ALN_SIM     ?= verilator
ALN_SEED    ?= 1
ALN_TIMEOUT ?= 300
ALN_JOBS    ?= $(shell nproc)
ALN_CFLAGS  ?= -O2
ALN_VFLAGS  ?=

ALN_TESTS := pos_sweep pos_skew pos_range gate_mix tag_collision \
             gate_inflight tx_delay busy busy_pins reset_mid pin_busy swap_clock pos_clock

ALN_RTL := rtl/pk_aln.v rtl/pk_aln_rx.v rtl/pk_aln_tx.v rtl/pk_aln_gate.v rtl/pk_aln_busy.v
ALN_SVA := dv/sva/pk_aln_chk.sv
ALN_TB  := dv/unit/aln/tb_aln.cpp

ifndef SIM_VERILATE
include tools/flow.mk
endif

# ----------------------------------------------------------------------------
# Model build
# ----------------------------------------------------------------------------
ALN_OBJ := $(ALN_BUILD)/obj_$(ALN_SIM)
ALN_BIN := $(ALN_OBJ)/Vpk_aln

ifeq ($(ALN_SIM),verilator)
ALN_VERILATE := verilator
else ifeq ($(ALN_SIM),simulator)
ALN_VERILATE := $(SIM_VERILATE)
else
$(error aln.mk: ALN_SIM must be verilator or simulator, not $(ALN_SIM))
endif

ALN_FLAGS := --cc --exe --build -j $(ALN_JOBS) \
             --top-module pk_aln \
             --assert --x-assign unique --x-initial unique \
             -Irtl/include \
             -Mdir $(ALN_OBJ) -o Vpk_aln \
             -CFLAGS "$(ALN_CFLAGS)" \
             $(ALN_RTL) $(ALN_SVA) $(abspath $(ALN_TB)) $(ALN_VFLAGS)

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# Each test passes only by exiting 0, so a mismatch, an assertion or the
# time-out each fail it.
ALN_RESULTS := $(ALN_BUILD)/results
ALN_LOGS    := $(ALN_BUILD)/logs
ALN_STATUS  := $(addprefix $(ALN_RESULTS)/,$(addsuffix .status,$(ALN_TESTS)))
ALN_RUNARGS  = +verilator+rand+reset+2 +verilator+seed+$(ALN_SEED) +seed=$(ALN_SEED) \
               +coverage=$(ALN_LOGS)/$*.dat

.PHONY: aln-test aln-build aln-run ALN_FORCE

aln-test:
	@$(MAKE) -f dv/unit/aln/aln.mk --no-print-directory aln-build || \
	  { echo "0 passed, $(words $(ALN_TESTS)) failed"; exit 1; }
	@$(MAKE) -f dv/unit/aln/aln.mk --no-print-directory -j $(ALN_JOBS) aln-run

aln-build:
	@mkdir -p $(ALN_OBJ)
	$(ALN_VERILATE) $(ALN_FLAGS)

aln-run: $(ALN_STATUS)
	@pass=0; fail=0; \
	for status in $(ALN_STATUS); do \
	  if [ "$$(cat $$status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(ALN_RESULTS)/%.status: ALN_FORCE
	@mkdir -p $(ALN_RESULTS) $(ALN_LOGS)
	@rm -f $@
	@rc=0; \
	timeout --kill-after=10 $(ALN_TIMEOUT) $(ALN_BIN) +test=$* $(ALN_RUNARGS) > $(ALN_LOGS)/$*.log 2>&1 || rc=$$?; \
	case $$rc in \
	  0)   status=pass ;; \
	  124) status=timeout ;; \
	  *)   status=fail ;; \
	esac; \
	echo $$status > $@; \
	printf '%-8s %s\n' $$status $*

ALN_FORCE:
