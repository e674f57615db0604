# ============================================================================
# pnr.mk : layout of the slice unit by unit and whole
# ============================================================================

# Every unit is synthesized and laid out alone, from syn/config.mk and
# syn/constraints.sdc, with the full clock and the port budgets of
# syn/budgets.tcl. pk_glue holds the top's reset synchronizer and DFI input
# register. pnr-top lays out the whole slice flat under the slice's own
# budgets.
PNR_UNITS ?= pk_glue pk_reg pk_seq pk_aln pk_mon pk_upd pk_tim pk_thr pk_pat pk_cod pk_eye pk_dft
PNR_BUILD := $(BUILD)/pnr
PNR_RUNS  ?= 2

PNR_TARGETS   := $(addprefix pnr-,$(PNR_UNITS))
EQUIV_TARGETS := $(addprefix pnr-equiv-,$(PNR_UNITS))

.PHONY: signoff pnr pnr-equiv pnr-reset pnr-gate pnr-report pnr-readme pnr-top \
        pnr-top-report pnr-top-equiv pnr-top-net-equiv $(PNR_TARGETS) $(EQUIV_TARGETS)

# Each routed netlist is checked, and the report then fails on any unit that
# does not pass.
pnr: $(PNR_TARGETS)
	@$(MAKE) --no-print-directory -k $(EQUIV_TARGETS); \
	$(MAKE) --no-print-directory pnr-report

pnr-equiv: $(EQUIV_TARGETS)

# The table of every unit, which fails on a missing report, a failed figure
# or a port delay that the constraints no longer give. The buffer library
# holds the driving cell that the constraints name. pnr-readme also writes
# the table into the README.
REPORT_ARGS = --constraints $(SDC) --liberty $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz

pnr-report: libraries
	@python3 syn/layout_report.py $(REPORT_ARGS) $(PNR_BUILD) $(PNR_UNITS)

pnr-readme: libraries
	@python3 syn/layout_report.py $(REPORT_ARGS) --update README.rst $(PNR_BUILD) $(PNR_UNITS)

# ----------------------------------------------------------------------------
# Whole sign-off
# ----------------------------------------------------------------------------
# Every step runs even after another fails, and the target fails at the
# end if any did. PNR_RUNS layouts run at once.
signoff:
	@status=0; \
	$(MAKE) --no-print-directory synth || status=1; \
	$(MAKE) --no-print-directory -k -j $(PNR_RUNS) $(PNR_TARGETS) || status=1; \
	$(MAKE) --no-print-directory -k -j $(PNR_RUNS) $(EQUIV_TARGETS) || status=1; \
	$(MAKE) --no-print-directory pnr-reset || status=1; \
	$(MAKE) --no-print-directory pnr-gate || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
# The layout's netlist and the stages that guide its equivalence check come
# from one synthesis run.
pnr_unit = $(patsubst pnr-%,%,$@)
pnr_dir  = $(PNR_BUILD)/$(pnr_unit)

# The RTL is copied first, so that the check of the routed netlist reads the
# same text as synthesis did.
$(PNR_TARGETS): TOP = $(pnr_unit)
$(PNR_TARGETS): FILELIST = $(pnr_dir)/rtl/pk_slice.f
$(PNR_TARGETS): SYNTH_STAGES = $(abspath $(pnr_dir))/stages
$(PNR_TARGETS): export PK_LAYOUT_TOP = $(pnr_unit)
$(PNR_TARGETS): libraries
	@rm -rf $(pnr_dir)
	@mkdir -p $(pnr_dir)
	@cp -r rtl $(pnr_dir)/rtl
	@echo "synthesis of $(TOP) into $(pnr_dir)/synth"
	@$(call synth_run,$(pnr_dir)/synth,)
	@echo "layout of $(TOP) into $(pnr_dir)/flow"
	@start=$$(date +%s); \
	{ $(call pnr_run,$(pnr_dir)/flow,$(pnr_dir)/synth/$(TOP).v); } \
	  > $(pnr_dir)/flow.log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(pnr_dir)/flow_seconds; \
	test $$status -eq 0 || { tail -n 30 $(pnr_dir)/flow.log; \
	  echo "layout of $(TOP) failed, see $(pnr_dir)/flow.log" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Whole slice
# ----------------------------------------------------------------------------
# The slice is laid out flat in one run, with its clock and reset trees
# built across every unit. Synthesis keeps the ports of every unit and of
# the edge select, and names each cell under its own module, so the top
# report can tell the nets between units and the owner compares from the
# units' own logic. The run takes PNR_TOP_JOBS threads, and its peak
# memory is written beside the log. The stages of the synthesis run guide
# the equivalence check of the routed slice.
TOP_DIR      := $(PNR_BUILD)/pk_slice
TOP_KEEP     := $(PNR_UNITS) pk_dft_edge
TOP_RESULTS  := $(TOP_DIR)/flow/results/asap7/pk_slice/base
PNR_TOP_JOBS ?= 4

pnr-top: TOP = pk_slice
pnr-top: JOBS = $(PNR_TOP_JOBS)
pnr-top: FILELIST = $(TOP_DIR)/rtl/pk_slice.f
pnr-top: SYNTH_KEEP = $(TOP_KEEP)
pnr-top: SYNTH_STAGES = $(abspath $(TOP_DIR))/stages
pnr-top: export PK_LAYOUT_TOP = pk_slice
pnr-top: libraries
	@rm -rf $(TOP_DIR)
	@mkdir -p $(TOP_DIR)/flow
	@cp -r rtl $(TOP_DIR)/rtl
	@echo "synthesis of $(TOP) into $(TOP_DIR)/synth"
	@$(call synth_run,$(TOP_DIR)/synth,)
	@echo "layout of $(TOP) into $(TOP_DIR)/flow"
	@start=$$(date +%s); \
	time -v -o $(TOP_DIR)/flow_usage.txt \
	  sh -c '$(call pnr_run,$(TOP_DIR)/flow,$(TOP_DIR)/synth/$(TOP).v)' \
	  > $(TOP_DIR)/flow.log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(TOP_DIR)/flow_seconds; \
	test $$status -eq 0 || { tail -n 30 $(TOP_DIR)/flow.log; \
	  echo "layout of $(TOP) failed, see $(TOP_DIR)/flow.log" >&2; exit 1; }
	@$(MAKE) --no-print-directory pnr-top-report

# Slack at both corners, clock latency by unit, the nets between units and
# the paths through the top's own gates, from the routed slice
pnr-top-report: JOBS = $(PNR_TOP_JOBS)
pnr-top-report: export PK_LAYOUT_TOP = pk_slice
pnr-top-report: export PK_TOP_REPORT = $(abspath $(TOP_DIR)/top.rpt)
pnr-top-report: libraries
	@test -f $(TOP_RESULTS)/6_final.odb -a -f $(TOP_RESULTS)/6_final.spef || \
	  { echo "no routed slice in $(TOP_RESULTS), run make pnr-top" >&2; exit 1; }
	@echo "top report of the routed slice in $(TOP_DIR)/top.rpt"
	@$(call pnr_run,$(TOP_DIR)/flow,$(TOP_DIR)/synth/pk_slice.v) run \
	  RUN_SCRIPT=$(abspath syn/pnr_top.tcl) > $(TOP_DIR)/top.log 2>&1 || \
	  { tail -n 30 $(TOP_DIR)/top.log; echo "top report failed, see $(TOP_DIR)/top.log" >&2; exit 1; }
	@cat $(TOP_DIR)/top.rpt

# ----------------------------------------------------------------------------
# Routed netlist against the RTL
# ----------------------------------------------------------------------------
# The check reads the routed netlist in place of the synthesized one, with
# the stages of the synthesis run that the layout started from. The
# reference is the RTL of the tree at the time of the check, copied first,
# so a layout made before an edit elsewhere in the tree still counts once
# it is proved against the text that is released.
equiv_unit = $(patsubst pnr-equiv-%,%,$@)
equiv_dir  = $(PNR_BUILD)/$(equiv_unit)/equiv

# $(call equiv_stage,DIR,STAGES,NETLIST): a fresh check folder with the RTL,
# the stages and the routed netlist in the places that equiv_run reads
equiv_stage = rm -rf $(1) && mkdir -p $(1)/in $(1)/synth && cp -r rtl $(1)/rtl && \
  cp -r $(2) $(1)/in/stages && cp $(3) $(1)/synth/$(TOP).v

$(EQUIV_TARGETS): TOP = $(equiv_unit)
$(EQUIV_TARGETS): FILELIST = $(equiv_dir)/rtl/pk_slice.f
$(EQUIV_TARGETS): EQUIV_CLOCK = $(if $(filter pk_glue,$(equiv_unit)),pk_clk,clk)
$(EQUIV_TARGETS): libraries
	@test -f $(PNR_BUILD)/$(TOP)/flow/results/asap7/$(TOP)/base/6_final.v -a \
	  -d $(PNR_BUILD)/$(TOP)/stages || \
	  { echo "no routed netlist of $(TOP), run make pnr-$(TOP)" >&2; exit 1; }
	@$(call equiv_stage,$(equiv_dir),$(PNR_BUILD)/$(TOP)/stages, \
	  $(PNR_BUILD)/$(TOP)/flow/results/asap7/$(TOP)/base/6_final.v)
	@echo "equivalence of the routed $(TOP) in $(equiv_dir)"
	@$(call equiv_run,$(equiv_dir))

# Routed slice
# The flat slice is checked as each unit is, from the final netlist of
# make pnr-top and the stages of its synthesis. It holds about five times
# the cells of the largest unit, so it has wall and memory budgets of its
# own. Wall time and peak memory are written to usage.txt.
TOP_EQUIV_DIR        := $(TOP_DIR)/equiv
PNR_TOP_EQUIV_WALL_S ?= 1800
PNR_TOP_EQUIV_GB     ?= 8

TOP_EQUIV_TARGETS := pnr-top-equiv pnr-top-net-equiv

$(TOP_EQUIV_TARGETS): TOP = pk_slice
$(TOP_EQUIV_TARGETS): JOBS = $(PNR_TOP_JOBS)
$(TOP_EQUIV_TARGETS): EQUIV_CLOCK = pk_clk
$(TOP_EQUIV_TARGETS): EQUIV_WALL_S = $(PNR_TOP_EQUIV_WALL_S)
$(TOP_EQUIV_TARGETS): EQUIV_RSS_GB = $(PNR_TOP_EQUIV_GB)
$(TOP_EQUIV_TARGETS): EQUIV_WRAP = time -v -o usage.txt

pnr-top-equiv: FILELIST = $(TOP_EQUIV_DIR)/rtl/pk_slice.f
pnr-top-equiv: libraries
	@test -f $(TOP_RESULTS)/6_final.v -a -d $(TOP_DIR)/stages || \
	  { echo "no routed netlist or stages of pk_slice, run make pnr-top" >&2; exit 1; }
	@$(call equiv_stage,$(TOP_EQUIV_DIR),$(TOP_DIR)/stages,$(TOP_RESULTS)/6_final.v)
	@echo "equivalence of the routed $(TOP) in $(TOP_EQUIV_DIR)"
	@$(call equiv_run,$(TOP_EQUIV_DIR))

# Routed slice against its own synthesis
# The routed netlist of make pnr-top is checked against the synthesized
# netlist that the layout started from. This proves the layout step alone,
# and does not replace pnr-top-equiv.
TOP_NET_EQUIV_DIR := $(TOP_DIR)/net_equiv

pnr-top-net-equiv: libraries
	@test -f $(TOP_RESULTS)/6_final.v -a -f $(TOP_DIR)/synth/pk_slice.v || \
	  { echo "no routed or synthesized netlist of pk_slice, run make pnr-top" >&2; exit 1; }
	@rm -rf $(TOP_NET_EQUIV_DIR) && mkdir -p $(TOP_NET_EQUIV_DIR)/in
	@cp $(TOP_DIR)/synth/pk_slice.v $(TOP_NET_EQUIV_DIR)/in/golden.v
	@cp $(TOP_RESULTS)/6_final.v $(TOP_NET_EQUIV_DIR)/in/net.v
	@echo "equivalence of the routed $(TOP) with its synthesis in $(TOP_NET_EQUIV_DIR)"
	@$(call netlist_equiv_run,$(TOP_NET_EQUIV_DIR))

# ----------------------------------------------------------------------------
# Reset from unknown state
# ----------------------------------------------------------------------------
# The netlist of make synth is run from unknown register values in four
# states, and every control output must be known after reset.
RESET_DIR   := $(PNR_BUILD)/reset_x
CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
SLICE_NET   := $(BUILD)/synth/$(TOP).v

pnr-reset: libraries
	@test -f $(SLICE_NET) || { echo "no netlist $(SLICE_NET), run make synth" >&2; exit 1; }
	@rm -rf $(RESET_DIR)
	@echo "reset from unknown state in $(RESET_DIR)"
	@$(call gate_sim_run,$(RESET_DIR),$(CELL_MODELS) $(MACRO_MODELS) \
	  $(SLICE_NET) dv/gate/tb_reset_x.v,tb_reset_x)

# ----------------------------------------------------------------------------
# Top-level test of the netlist
# ----------------------------------------------------------------------------
# The C++ harness drives the netlist of make synth in place of the RTL, with
# the cell models and the RAM model, and the test passes on exit 0 as in
# make test. The bound checkers read signals that synthesis has flattened,
# so they are left out of this build.
GATE_DIR     := $(PNR_BUILD)/gate
GATE_LIST    := $(abspath $(GATE_DIR))/netlist.f
GATE_TESTS   ?= train_accuracy.1
GATE_TIMEOUT ?= 3600

gate_dv = $(MAKE) -f dv/dv.mk --no-print-directory DV_SIM=simulator \
  DV_BUILD=$(GATE_DIR) DV_FILELIST=$(GATE_LIST) DV_SVA= DV_JOBS=$(JOBS) \
  DV_TESTS="$(GATE_TESTS)" DV_TIMEOUT=$(GATE_TIMEOUT)

pnr-gate: libraries
	@test -f $(SLICE_NET) || { echo "no netlist $(SLICE_NET), run make synth" >&2; exit 1; }
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(abspath $(CELL_MODELS) $(MACRO_MODELS) $(SLICE_NET)) > $(GATE_LIST)
	@echo "top-level test of $(SLICE_NET) in $(GATE_DIR)"
	@$(gate_dv) $(GATE_DIR)/obj_simulator/Vtb
	@$(gate_dv) run
