# ============================================================================
# Makefile : lint, elaboration, tests and synthesis of the slice
# ============================================================================

TOP      := pk_slice
FILELIST := rtl/pk_slice.f
SDC      := syn/constraints.sdc
BUILD    := build
JOBS     := $(shell nproc)

# The minimal build leaves out the eye scanner and the drift tracker.
MIN_PARAMS := PK_EYESCAN_EN=0 PK_TRACKER_EN=0

# ----------------------------------------------------------------------------
# Memory macros
# ----------------------------------------------------------------------------
MACRO_DEFINE := PK_ASAP7_MACROS
MACRO_CELLS  := fakeram7_2048x39
MACRO_MODELS := dv/models/fakeram7_2048x39.v

# ----------------------------------------------------------------------------
# ASAP7 slow corner
# ----------------------------------------------------------------------------
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR      := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS    := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS   := $(LIB_DIR)/fakeram7_2048x39.lib
DONT_USE     := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include tools/flow.mk
include dv/checkers.mk
include dv/formal/formal.mk
include syn/pnr.mk

RTL_SOURCES := $(wildcard rtl/*.v rtl/wrap/*.v)
FORMAT      := verible-verilog-format --flagfile=.verible-format

.PHONY: lint lint-verilator lint-verilator-min lint-slang lint-slang-min \
        elab test coverage mutants formal synth equiv libraries model format format-check ci-tools clean

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# The RTL is read as Verilog-2005 and the checkers, which every test build
# binds, as SystemVerilog.
VERILATOR_LINT := verilator --lint-only -Wall --default-language 1364-2005 +1800-2017ext+sv \
                  --top-module $(TOP) \
                  lint/verilator.vlt -F $(FILELIST) $(DV_CHECKERS)
SLANG_LINT     := slang --quiet -Werror --std 1800-2017 \
                  --map-keyword-version 1364-2005+.../*.v,.../*.vh \
                  --top $(TOP) -F $(FILELIST) $(DV_CHECKERS)

lint: lint-verilator lint-verilator-min lint-slang lint-slang-min

lint-verilator:
	$(VERILATOR_LINT)

lint-verilator-min:
	$(VERILATOR_LINT) $(addprefix -G,$(MIN_PARAMS))

lint-slang:
	$(SLANG_LINT)

lint-slang-min:
	$(SLANG_LINT) $(addprefix -G ,$(MIN_PARAMS))

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# Both builds are read as synthesis reads them, with the RAM macros in place.
elab:
	$(call elab_run,)
	$(call elab_run,$(MIN_PARAMS))

# ----------------------------------------------------------------------------
# Tests and models
# ----------------------------------------------------------------------------
test:
	$(MAKE) -f dv/dv.mk test

# Line, branch and cover-point coverage of the top-level and unit tests
coverage:
	$(MAKE) -f dv/coverage.mk coverage

model:
	$(MAKE) -C dv/model

# Deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of the RTL
mutants:
	bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
synth: libraries
	@echo "synthesis of $(TOP) into $(BUILD)/synth"
	@$(call synth_run,$(BUILD)/synth,)
	@cat $(BUILD)/synth/summary.txt

# The synthesized netlist is proved equal to the RTL of the full build.
equiv: SYNTH_STAGES = $(BUILD)/equiv/in/stages
equiv: libraries
	@rm -rf $(BUILD)/equiv
	@mkdir -p $(BUILD)/equiv/in
	@echo "synthesis of $(TOP) into $(BUILD)/equiv/synth"
	@$(call synth_run,$(BUILD)/equiv/synth,)
	@echo "equivalence check in $(BUILD)/equiv"
	@$(call equiv_run,$(BUILD)/equiv)

libraries:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@for lib in $(SLOW_LIBS) $(MACRO_LIBS); do \
	  test -f $$lib || { echo "missing library $$lib" >&2; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Format
# ----------------------------------------------------------------------------
format:
	$(FORMAT) --inplace $(RTL_SOURCES)

# The formatter checks one file a call.
format-check:
	@status=0; \
	for file in $(RTL_SOURCES); do \
	  $(FORMAT) --verify $$file > /dev/null 2>&1 || \
	    { echo "format-check: $$file is not formatted"; status=1; }; \
	done; \
	exit $$status

# Programs that the CI targets call, checked by the CI script
ci-tools:
	@echo verilator verilator_coverage slang sby eqy yosys yosys-abc yices-smt2 bitwuzla $(FLOW_CI_TOOLS)

clean:
	rm -rf $(BUILD)
