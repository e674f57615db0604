# ============================================================================
# formal.mk : formal proofs and their fault checks
# ============================================================================
# Included by the top Makefile. Run from the repository root: make formal

FORMAL_BUILD   ?= build/formal
FORMAL_TIMEOUT ?= 300
FORMAL_JOBS    ?= 2
FORMAL_SBY     ?= sby

FORMAL_MAKE := $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory

# ----------------------------------------------------------------------------
# Runs, unit.task, each a task of dv/formal/<unit>.sby
# ----------------------------------------------------------------------------
FORMAL_RUNS := \
  pk_aln_gate.prove pk_aln_gate.cover \
  pk_cod_wq.prove pk_cod_wq.cover \
  pk_seq_cmd.prove pk_seq_cmd.cover \
  pk_upd_ctl.prove pk_upd_ctl.prove_zero pk_upd_ctl.progress pk_upd_ctl.cover pk_upd_ctl.progress_cover \
  pk_upd_store.prove pk_upd_store.cover \
  pk_mon_win.prove pk_mon_win.cover \
  pk_dft_ctl.prove pk_dft_ctl.cover \
  pk_seq_gap.prove pk_seq_gap.cover \
  pk_seq_ref.prove pk_seq_ref.cover

FORMAL_RESULTS := $(FORMAL_BUILD)/results
FORMAL_LOGS    := $(FORMAL_BUILD)/logs
FORMAL_STATUS  := $(addprefix $(FORMAL_RESULTS)/,$(addsuffix .status,$(FORMAL_RUNS)))

# Faults for the fault check, one per line of the table
FORMAL_FAULT_TABLE  := dv/formal/faults.txt
FORMAL_FAULTS       := $(shell awk '!/^\#/ && NF { print $$1 }' $(FORMAL_FAULT_TABLE))
FORMAL_FAULT_DIR    := $(FORMAL_BUILD)/faults
FORMAL_FAULT_STATUS := $(addprefix $(FORMAL_FAULT_DIR)/,$(addsuffix .status,$(FORMAL_FAULTS)))

# Faults of the same table that a top-level run must also catch
FORMAL_SIM_TABLE  := dv/formal/faults_sim.txt
FORMAL_SIM_FAULTS := $(shell awk '!/^\#/ && NF { print $$1 }' $(FORMAL_SIM_TABLE))
FORMAL_SIM_DIR    := $(FORMAL_BUILD)/faults_sim
FORMAL_SIM_STATUS := $(addprefix $(FORMAL_SIM_DIR)/,$(addsuffix .status,$(FORMAL_SIM_FAULTS)))
FORMAL_SIM_BUILD  ?= 2
FORMAL_SIM_CFLAGS ?= -O0 -std=c++17

.PHONY: formal formal-run formal-faults formal-faults-run formal-faults-sim formal-faults-sim-run \
        rev-equiv FORMAL_FORCE

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# A run passes only when the tool exits 0 and reports PASS. A failed,
# undecided or timed-out proof fails, and so does a run that cannot start.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_RESULTS)
	@$(FORMAL_MAKE) -j $(FORMAL_JOBS) formal-run

formal-run: $(FORMAL_STATUS)
	@pass=0; fail=0; \
	for status in $(FORMAL_STATUS); do \
	  if [ "$$(cut -d' ' -f1 $$status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(FORMAL_RESULTS)/%.status: FORMAL_FORCE
	@mkdir -p $(FORMAL_RESULTS) $(FORMAL_LOGS)
	@rm -f $@
	@unit=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	log=$(FORMAL_LOGS)/$*.log; start=$$(date +%s); rc=0; \
	timeout --kill-after=10 $(FORMAL_TIMEOUT) \
	  $(FORMAL_SBY) -f dv/formal/$$unit.sby -d $(FORMAL_BUILD)/$* $$task > $$log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$log; then status=pass; \
	elif [ $$rc -eq 124 ]; then status=timeout; \
	else status=fail; fi; \
	echo "$$status $$seconds" > $@; \
	printf '%-8s %-26s %4s s\n' $$status $* $$seconds

# ----------------------------------------------------------------------------
# Fault check
# ----------------------------------------------------------------------------
# Each fault edits one line of a copy of the RTL under the fault folder and
# reruns one proof there. It is caught only when that proof fails on one of
# the assertions named for it. An edit that changes nothing counts as missed.
formal-faults:
	@mkdir -p $(FORMAL_FAULT_DIR)
	@rm -f $(FORMAL_FAULT_DIR)/*.status
	@$(FORMAL_MAKE) -j $(FORMAL_JOBS) formal-faults-run

formal-faults-run: $(FORMAL_FAULT_STATUS)
	@caught=0; missed=0; \
	for status in $(FORMAL_FAULT_STATUS); do \
	  if [ "$$(cut -d' ' -f1 $$status 2>/dev/null)" = caught ]; then caught=$$((caught + 1)); \
	  else missed=$$((missed + 1)); fi; \
	done; \
	echo "$$caught caught, $$missed missed"; \
	test $$missed -eq 0

$(FORMAL_FAULT_DIR)/%.status: FORMAL_FORCE
	@rm -rf $(FORMAL_FAULT_DIR)/$* $@
	@mkdir -p $(FORMAL_FAULT_DIR)/$*/dv
	@cp -r rtl $(FORMAL_FAULT_DIR)/$*/rtl
	@cp -r dv/formal $(FORMAL_FAULT_DIR)/$*/dv/formal
	@awk -v name=$* '$$1 == name' $(FORMAL_FAULT_TABLE) | \
	{ read -r name run file expect edit; \
	  unit=$${run%.*}; task=$${run#*.}; dir=$(FORMAL_FAULT_DIR)/$*; \
	  sed -i -e "$$edit" $$dir/$$file; \
	  if cmp -s $$file $$dir/$$file; then \
	    echo "missed" > $@; printf '%-8s %-22s edit did not apply\n' missed $*; exit 0; \
	  fi; \
	  rc=0; ( cd $$dir && timeout --kill-after=10 $(FORMAL_TIMEOUT) \
	    $(FORMAL_SBY) -f dv/formal/$$unit.sby -d run $$task > run.log 2>&1 ) || rc=$$?; \
	  summary=$$dir/run.log; \
	  if [ -f $$dir/run/FAIL ]; then summary=$$dir/run/FAIL; fi; \
	  failed=$$(grep -o 'failed assertion [^ ]*' $$summary | sed 's/.*[.]//' | sort -u); \
	  step=$$(grep -o 'failed assertion .* step [0-9]*' $$summary | head -n 1 | \
	    sed 's/.* step //'); \
	  if [ $$rc -eq 2 ] && echo "$$failed" | grep -qxE "$$(echo $$expect | tr ',' '|')"; then \
	    status=caught; \
	  else status=missed; fi; \
	  echo "$$status $$step $$(echo $$failed | tr ' ' ',')" > $@; \
	  printf '%-8s %-22s %-20s step %s\n' $$status $* \
	    "$$(echo $$failed | tr ' ' ',')" "$${step:--}"; }

# ----------------------------------------------------------------------------
# One module against an earlier revision
# ----------------------------------------------------------------------------
# make rev-equiv REV=revision MODULE=module proves the module of the working
# tree equal from reset to the same module in REV, with every parameter set
# of the full and the minimal build. REV_METHOD=matched pairs the registers
# by name, and REV_LATER takes the later side from a revision.
REV_METHOD ?= miter
REV_LATER  ?=

rev-equiv:
	@test -n "$(REV)" && test -n "$(MODULE)" || \
	  { echo "rev-equiv needs REV and MODULE" >&2; exit 2; }
	@REV_EQUIV_METHOD=$(REV_METHOD) REV_EQUIV_LATER=$(REV_LATER) \
	  bash dv/formal/rev_equiv.sh $(REV) $(MODULE) $(MIN_PARAMS)

# ----------------------------------------------------------------------------
# Fault check in simulation
# ----------------------------------------------------------------------------
# Each fault of the simulation table is applied to a copy of the RTL as above,
# and the top-level run named for it is built from that copy with every
# checker bound. It is caught only when the run fails and its log names one
# of the bound assertions given for it.
formal-faults-sim:
	@mkdir -p $(FORMAL_SIM_DIR)
	@rm -f $(FORMAL_SIM_DIR)/*.status
	@$(FORMAL_MAKE) -j $(FORMAL_JOBS) formal-faults-sim-run

formal-faults-sim-run: $(FORMAL_SIM_STATUS)
	@caught=0; missed=0; \
	for status in $(FORMAL_SIM_STATUS); do \
	  if [ "$$(cut -d' ' -f1 $$status 2>/dev/null)" = caught ]; then caught=$$((caught + 1)); \
	  else missed=$$((missed + 1)); fi; \
	done; \
	echo "$$caught caught, $$missed missed"; \
	test $$missed -eq 0

$(FORMAL_SIM_DIR)/%.status: FORMAL_FORCE
	@rm -rf $(FORMAL_SIM_DIR)/$* $@
	@mkdir -p $(FORMAL_SIM_DIR)/$*
	@cp -r rtl $(FORMAL_SIM_DIR)/$*/rtl
	@dir=$(FORMAL_SIM_DIR)/$*; \
	row=$$(awk -v name=$* '$$1 == name' $(FORMAL_FAULT_TABLE)); \
	run=$$(awk -v name=$* '$$1 == name { print $$2 }' $(FORMAL_SIM_TABLE)); \
	expect=$$(awk -v name=$* '$$1 == name { print $$3 }' $(FORMAL_SIM_TABLE)); \
	echo "$$row" | { read -r name proof file proved edit; \
	  test -n "$$name" && sed -i -e "$$edit" $$dir/$$file; \
	  if [ -z "$$name" ] || cmp -s $$file $$dir/$$file; then \
	    echo "missed" > $@; printf '%-8s %-22s edit did not apply\n' missed $*; exit 0; \
	  fi; \
	  dv="DV_FILELIST=$$dir/rtl/pk_slice.f DV_BUILD=$$dir/dv DV_TESTS=$$run DV_JOBS=$(FORMAL_SIM_BUILD)"; \
	  $(MAKE) -f dv/dv.mk --no-print-directory build-listed $$dv \
	    DV_CFLAGS="$(FORMAL_SIM_CFLAGS)" > $$dir/build.log 2>&1; \
	  $(MAKE) -f dv/dv.mk --no-print-directory run $$dv > $$dir/run.log 2>&1; \
	  log=$$dir/dv/logs/$$run.log; \
	  fired=$$(for name in $$(echo $$expect | tr ',' ' '); do \
	    grep 'Assertion failed' $$log 2>/dev/null | grep -qw $$name && echo $$name; \
	  done | tr '\n' ',' | sed 's/,$$//'); \
	  if [ "$$(cat $$dir/dv/results/$$run.status 2>/dev/null)" = fail ] && [ -n "$$fired" ]; then \
	    status=caught; else status=missed; fi; \
	  echo "$$status $$run $$fired" > $@; \
	  printf '%-8s %-22s %-18s %s\n' $$status $* $$run "$${fired:--}"; }

FORMAL_FORCE:
