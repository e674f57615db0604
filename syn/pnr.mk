# ============================================================================
# pnr.mk : layout of the slice unit by unit
# ============================================================================

# The slice is far past the size that one layout run takes, so every unit
# is synthesized and laid out alone, from syn/config.mk and
# syn/constraints.sdc, with the full clock and the port budgets of the slice.
PNR_UNITS ?= pk_reg pk_seq pk_aln pk_mon pk_upd pk_tim pk_thr pk_pat pk_cod pk_eye pk_dft
PNR_BUILD := $(BUILD)/pnr

PNR_TARGETS   := $(addprefix pnr-,$(PNR_UNITS))
EQUIV_TARGETS := $(addprefix pnr-equiv-,$(PNR_UNITS))

.PHONY: pnr pnr-equiv pnr-reset pnr-summary $(PNR_TARGETS) $(EQUIV_TARGETS)

pnr: $(PNR_TARGETS)
	@$(MAKE) --no-print-directory pnr-summary

pnr-equiv: $(EQUIV_TARGETS)

pnr-summary:
	@python3 syn/pnr_summary.py $(PNR_BUILD) $(PNR_UNITS)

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
# Routed netlist against the RTL
# ----------------------------------------------------------------------------
# The check reads the routed netlist in place of the synthesized one, with
# the stages of the synthesis run that the layout started from.
equiv_unit = $(patsubst pnr-equiv-%,%,$@)
equiv_dir  = $(PNR_BUILD)/$(equiv_unit)/equiv

$(EQUIV_TARGETS): TOP = $(equiv_unit)
$(EQUIV_TARGETS): FILELIST = $(PNR_BUILD)/$(TOP)/rtl/pk_slice.f
$(EQUIV_TARGETS): EQUIV_CLOCK = clk
$(EQUIV_TARGETS): libraries
	@test -f $(PNR_BUILD)/$(TOP)/flow/results/asap7/$(TOP)/base/6_final.v -a -f $(FILELIST) || \
	  { echo "no routed netlist of $(TOP), run make pnr-$(TOP)" >&2; exit 1; }
	@rm -rf $(equiv_dir)
	@mkdir -p $(equiv_dir)/in $(equiv_dir)/synth
	@cp -r $(PNR_BUILD)/$(TOP)/stages $(equiv_dir)/in/stages
	@cp $(PNR_BUILD)/$(TOP)/flow/results/asap7/$(TOP)/base/6_final.v $(equiv_dir)/synth/$(TOP).v
	@echo "equivalence of the routed $(TOP) in $(equiv_dir)"
	@$(call equiv_run,$(equiv_dir))

# ----------------------------------------------------------------------------
# Reset from unknown state
# ----------------------------------------------------------------------------
# The whole slice is synthesized and run from unknown register values in
# four states, and every control output must be known after reset.
RESET_DIR   := $(PNR_BUILD)/reset_x
CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)

pnr-reset: libraries
	@rm -rf $(RESET_DIR)
	@echo "synthesis of $(TOP) into $(RESET_DIR)/synth"
	@$(call synth_run,$(RESET_DIR)/synth,)
	@echo "reset from unknown state in $(RESET_DIR)"
	@$(call gate_sim_run,$(RESET_DIR),$(CELL_MODELS) $(MACRO_MODELS) \
	  $(RESET_DIR)/synth/$(TOP).v dv/gate/tb_reset_x.v,tb_reset_x)
