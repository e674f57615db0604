# ============================================================================
# cod.mk : lane codec unit testbench
# ============================================================================
# Run from the repository root: make -f dv/unit/cod/cod.mk cod-test
# Every test runs twice, once with the house code and once with the second
# table and CRC-12 of the alt_code test case, whose folder then comes first
# on the include path. COD_SIM=simulator builds the same harness with the
# simulator instead of Verilator.

COD_DIR     := dv/unit/cod
COD_BUILD   ?= build/cod/$(COD_SIM)
COD_SEED    ?= 1
COD_JOBS    ?= $(shell nproc)
COD_TIMEOUT ?= 300
COD_SIM     ?= verilator

include tools/flow.mk

ifeq ($(COD_SIM),verilator)
COD_VERILATE := verilator
else ifeq ($(COD_SIM),simulator)
COD_VERILATE := $(SIM_VERILATE)
else
$(error cod.mk: COD_SIM must be verilator or simulator, not $(COD_SIM))
endif

COD_TESTS := encode decode crc queue queue_errors queue_stale random reset
COD_CODES := house alt

COD_RTL  := rtl/pk_cod.v rtl/pk_cod_enc.v rtl/pk_cod_dec.v rtl/pk_cod_crc.v rtl/pk_cod_wq.v
COD_SVA  := dv/sva/pk_cod_chk.sv
COD_SRCS := $(COD_DIR)/tb_cod.cpp $(COD_DIR)/cod_ref.cpp
COD_HDRS := $(COD_DIR)/cod_ref.h rtl/include/pk_defs.vh

COD_INC_house := rtl/include
COD_INC_alt   := dv/tests/cases/alt_code rtl/include
COD_VH_house  := rtl/include/pk_code.vh
COD_VH_alt    := dv/tests/cases/alt_code/pk_code.vh

# The error test breaks the write timing on purpose.
COD_ARGS_queue_errors := +pk_cod_wq_err_ok
COD_ARGS_queue_stale := +pk_cod_wq_err_ok

COD_STATUS := $(foreach code,$(COD_CODES),$(foreach test,$(COD_TESTS),\
                $(COD_BUILD)/results/$(code)-$(test).status))

.PHONY: cod-test cod-build cod-clean

cod-test: cod-build
	@$(MAKE) -f $(COD_DIR)/cod.mk --no-print-directory -j $(COD_JOBS) $(COD_STATUS)
	@pass=0; fail=0; \
	for status in $(COD_STATUS); do \
	  if [ "$$(cat $$status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

cod-build: $(foreach code,$(COD_CODES),$(COD_BUILD)/$(code)/Vpk_cod)

# ----------------------------------------------------------------------------
# Model builds
# ----------------------------------------------------------------------------
define cod_build_rule
$(COD_BUILD)/$(1)/Vpk_cod: $(COD_RTL) $(COD_SVA) $(COD_SRCS) $(COD_HDRS) $(COD_VH_$(1))
	@mkdir -p $(COD_BUILD)/$(1)
	$(COD_VERILATE) --cc --exe --build -j $(COD_JOBS) --top-module pk_cod \
	  --assert --x-assign unique --x-initial unique \
	  -Mdir $(COD_BUILD)/$(1) -o Vpk_cod \
	  -CFLAGS "-O2 -I$(abspath $(COD_DIR))" \
	  $(addprefix -I,$(COD_INC_$(1))) \
	  $(COD_RTL) $(COD_SVA) $(abspath $(COD_SRCS))
endef

$(foreach code,$(COD_CODES),$(eval $(call cod_build_rule,$(code))))

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# A test passes only by exiting 0, so a failed check or assertion fails it.
define cod_run_rule
$(COD_BUILD)/results/$(1)-%.status: $(COD_BUILD)/$(1)/Vpk_cod FORCE
	@mkdir -p $(COD_BUILD)/results $(COD_BUILD)/logs
	@rm -f $$@
	@rc=0; \
	timeout --kill-after=10 $(COD_TIMEOUT) $(COD_BUILD)/$(1)/Vpk_cod +test=$$* \
	  +code=$(COD_VH_$(1)) +seed=$(COD_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(COD_SEED) $$(COD_ARGS_$$*) \
	  > $(COD_BUILD)/logs/$(1)-$$*.log 2>&1 || rc=$$$$?; \
	case $$$$rc in \
	  0)   status=pass ;; \
	  124) status=timeout ;; \
	  *)   status=fail ;; \
	esac; \
	echo $$$$status > $$@; \
	printf '%-8s %s\n' $$$$status $(1)-$$*
endef

$(foreach code,$(COD_CODES),$(eval $(call cod_run_rule,$(code))))

.PHONY: FORCE
FORCE:

cod-clean:
	rm -rf $(COD_BUILD)
