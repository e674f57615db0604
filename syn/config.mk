# ============================================================================
# config.mk : layout settings for OpenROAD-flow-scripts on ASAP7
# ============================================================================
# Read by the flow's Makefile as DESIGN_CONFIG. Paths count from the
# repository, found from this file's place.

PK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# The slice, or one unit of it when the slice is laid out unit by unit
PK_LAYOUT_TOP ?= pk_slice

export DESIGN_NAME     = $(PK_LAYOUT_TOP)
export DESIGN_NICKNAME = $(PK_LAYOUT_TOP)
export PLATFORM        = asap7

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# Taken from the slice's file list, so that list stays the only one.
PK_FILELIST := $(PK_ROOT)/rtl/pk_slice.f
PK_LIST     := $(shell sed -e 's|//.*||' $(PK_FILELIST))

export VERILOG_FILES        = $(addprefix $(PK_ROOT)/rtl/,$(filter %.v,$(PK_LIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(PK_ROOT)/rtl/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(PK_LIST))))
export VERILOG_DEFINES      = -D PK_ASAP7_MACROS
export SDC_FILE             = $(PK_ROOT)/syn/constraints.sdc
export PK_SYN_DIR           = $(PK_ROOT)/syn

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup is signed off at the slow corner and hold at the fast one.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION       = $(or $(PK_UTILIZATION_$(PK_LAYOUT_TOP)),40)
export CORE_ASPECT_RATIO      = $(or $(PK_ASPECT_$(PK_LAYOUT_TOP)),1)
export PLACE_DENSITY          = 0.60
export ABC_CLOCK_PERIOD_IN_PS = 1875

# ----------------------------------------------------------------------------
# Pins
# ----------------------------------------------------------------------------
# A unit laid out alone brings thousands of pins to its edge, so pins take
# every track, and the units with the most pins for their area get a lower
# utilization to make that edge long enough.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

PK_UTILIZATION_pk_reg = 16
PK_UTILIZATION_pk_upd = 23

# The top glue is a few dozen cells, so its core is sized for its power
# grid and pins rather than for its cells.
PK_UTILIZATION_pk_glue = 5

# The eye scanner's RAM is 20 um wide and 167 um tall, so its core is tall.
PK_ASPECT_pk_eye = 4

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# The flat slice lost 40 ps of setup between global and detailed routes on
# input ports padded for hold, so its repairs keep 50 ps of setup in hand.
PK_SETUP_MARGIN_pk_slice = 50

export SETUP_SLACK_MARGIN = $(or $(PK_SETUP_MARGIN_$(PK_LAYOUT_TOP)),0)
export POST_CTS_TCL       = $(PK_ROOT)/syn/pnr_hold.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PK_ROOT)/syn/pnr_corners.tcl
