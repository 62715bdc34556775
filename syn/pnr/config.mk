# Layout of one unit on ASAP7

# Name the unit and its inputs
# DESIGN_NAME and SYNTH_NETLIST_FILES are given on the command line, one unit a run.
PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SPT_ROOT := $(abspath $(PNR_HOME)/../..)

export PLATFORM        = asap7
export DESIGN_NAME     ?= spt_pnr_engine
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(SPT_ROOT)/syn/spt_top.sdc

# List the macros of the RAM wrapper
# Each model file of rtl/spt_models.f is named after its macro.
SPT_MACROS := $(basename $(notdir $(shell grep -v '^[[:space:]]*[-+]' $(SPT_ROOT)/rtl/spt_models.f)))
export ADDITIONAL_LEFS = $(foreach m,$(SPT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SPT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Time the slow and the fast corner
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Pad hold a little past zero
# Both corners are repaired together, so a small margin keeps the fast corner from ending
# a few picoseconds short after routing.
export HOLD_SLACK_MARGIN ?= 5

# The fakeram macros have no drawn layout
export GDS_ALLOW_EMPTY = fake.*

# Add the reset timing and the corner report
export PRE_CTS_TCL           = $(PNR_HOME)/reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corners.tcl

export NUM_CORES ?= 3
