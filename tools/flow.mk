# ============================================================================
# flow.mk : command lines of gatesyn, laypnr, poppy and eqcheck
# ============================================================================
# Included by the top Makefile and by dv/dv.mk. The callers set TOP,
# FILELIST, SDC, JOBS, the library lists and the macro variables.

GATESYN ?= gatesyn
LAYPNR  ?= laypnr
POPPY   ?= poppy
EQCHECK ?= eqcheck

# Called by lint, elab and test
FLOW_CI_TOOLS := $(GATESYN)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# $(call elab_run,PARAMS)
# Refuses latches, combinational loops and undriven or multiply driven nets.
# The macro models are trusted and stay black boxes.
elab_run = $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
  -D $(MACRO_DEFINE) \
  $(addprefix --ours ,$(MACRO_MODELS)) \
  $(addprefix --blackbox ,$(MACRO_CELLS)) \
  $(addprefix -G,$(1)) \
  -F $(FILELIST)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# $(call synth_run,OUT_DIR,PARAMS)
# Writes the netlist, reports and synth.log into OUT_DIR, and summary.txt
# with the estimate notes, totals and the worst endpoint of each unit.
synth_run = mkdir -p $(1) && \
  { SYNTH_TOP=$(TOP) \
    SYNTH_FILELIST=$(FILELIST) \
    SYNTH_SDC=$(SDC) \
    SYNTH_OUT=$(1) \
    SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" \
    SYNTH_DONT_USE="$(DONT_USE)" \
    SYNTH_DEFINES="$(MACRO_DEFINE)" \
    SYNTH_PARAMS="$(2)" \
    SYNTH_STAGES="$(SYNTH_STAGES)" \
    SYNTH_KEEP="$(SYNTH_KEEP)" \
    SYNTH_THREADS=$(JOBS) \
    $(GATESYN) tools/synth.tcl > $(1)/synth.log 2>&1 \
    || { tail -n 40 $(1)/synth.log; echo "synthesis failed, see $(1)/synth.log" >&2; exit 1; }; } && \
  { grep -E '\[FLOW-04[0-2]\]' $(1)/synth.log; \
    cat $(1)/results.txt $(1)/units.txt; } > $(1)/summary.txt

# ----------------------------------------------------------------------------
# Simulator build
# ----------------------------------------------------------------------------
# poppy verilate takes the options of verilator, so dv/dv.mk builds the same
# harness with either one (DV_SIM=simulator picks this one).
SIM_VERILATE := $(POPPY) verilate

# ----------------------------------------------------------------------------
# Equivalence of the synthesized netlist
# ----------------------------------------------------------------------------
# $(call equiv_run,DIR)
# Expects DIR/synth from synth_run with SYNTH_STAGES=DIR/in/stages. The
# checker refuses inputs in its working folder, so they go to DIR/in.
# Registers are paired one to one, and one may hold the complement of its
# partner because the ASAP7 flops with a reset have an inverted output only.
# Only exit 0 is a pass. Exit 2 (no answer) fails like a difference.
#
# Synthesis removes register bits that hold their reset value in every
# reachable state (masked register fields, for example) and registers that
# no output reads, and those leave partners of the reference without a pair.
# equiv_ref.sh removes the same bits from the reference by a proof of its
# own, so the pairing holds.
equiv_run = cp $(1)/synth/$(TOP).v $(1)/in/net.v && \
  $(GATESYN) ref --top $(TOP) -D $(MACRO_DEFINE) \
    $(addprefix --blackbox ,$(MACRO_CELLS)) \
    -F $(FILELIST) $(MACRO_MODELS) \
    -o $(1)/in/rtl.v --findings $(1)/in/findings.txt > $(1)/ref.log 2>&1 && \
  tools/equiv_ref.sh $(TOP) $(1) && \
  $(call equiv_check,$(1),in/ref.v,"golden_x: free" "coarse_cells: true" "hints: ['in/stages']")

# $(call netlist_equiv_run,DIR)
# DIR/in/golden.v, a synthesized netlist, against DIR/in/net.v, its routed
# layout. Both hold the same register cells under the same names, so they
# pair by name and no stages are needed.
netlist_equiv_run = $(call equiv_check,$(1),in/golden.v,)

# $(call equiv_check,DIR,GOLDEN,LINES)
# Writes the job of GOLDEN against DIR/in/net.v, with the quoted LINES added,
# and runs the checker in DIR
equiv_check = \
  { printf '%s\n' \
      "input_paths: ['$(2)', 'in/net.v']" \
      "verilog_design1_top: '$(TOP)'" \
      "verilog_design2_top: '$(TOP)'" \
      "liberty_files:"; \
    printf "  - '%s'\n" $(SLOW_LIBS) $(MACRO_LIBS); \
    printf '%s\n' \
      "mode: strict" \
      "registers: paired" \
      "polarity: either" \
      "controls: plain" \
      $(3) \
      "clock: ['$(EQUIV_CLOCK)']" \
      "budget_wall_s: $(EQUIV_WALL_S)" \
      $(if $(EQUIV_RSS_GB),"budget_rss_gb: $(EQUIV_RSS_GB)") \
      "threads: $(JOBS)" \
      "report_json: 'report.json'"; \
  } > $(1)/job.yaml && \
  cd $(1) && { $(EQUIV_WRAP) $(EQCHECK) --config job.yaml > equiv.log 2>&1; status=$$?; \
    grep -o 'Verdict: .*' equiv.log | cut -c1-400; exit $$status; }

# The routed units of about 84,000 cells took 12 to 27 minutes on a loaded
# machine with two threads, and 1.4 to 2.4 minutes on a lightly loaded one.
# EQUIV_RSS_GB bounds the checker's memory when set, and EQUIV_WRAP runs
# the checker under another command (time -v, for example).
EQUIV_WALL_S ?= 3600
EQUIV_CLOCK  ?= pk_clk
EQUIV_RSS_GB ?=
EQUIV_WRAP   ?=

# ----------------------------------------------------------------------------
# Place and route
# ----------------------------------------------------------------------------
# $(call pnr_run,DIR,NETLIST)
# The stock OpenROAD-flow-scripts flow with laypnr as its OpenROAD, on the
# synthesized netlist in place of the flow's own synthesis.
# The flow's own make runs serially, because two of its timing files are
# written only as a side effect of other steps and have no rule, so a
# parallel make from a caller's -j stops on them.
pnr_run = mkdir -p $(1) && \
  $(MAKE) -j1 -C $(1) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath syn/config.mk) \
    OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
    SYNTH_NETLIST_FILES=$(abspath $(2)) \
    WORK_HOME=$(abspath $(1)) \
    NUM_CORES=$(JOBS)

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# $(call gate_sim_run,DIR,FILES,TOP)
# Four-state run of a netlist with the cell models and no timing, so every
# register starts unknown. Only exit 0 passes, and $error exits 1.
gate_sim_run = mkdir -p $(1) && \
  { $(POPPY) sim -nospecify --top $(3) $(2) > $(1)/sim.log 2>&1; status=$$?; \
    tail -n 25 $(1)/sim.log; exit $$status; }
