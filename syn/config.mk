# ============================================================================
# config.mk : layout settings of one block on ASAP7
# ============================================================================
# The block comes in as a synthesized netlist (SYNTH_NETLIST_FILES) and its
# name as DESIGN_NAME, both given by the top Makefile. A value that a run of
# syn/pnr_runs.mk gives takes the place of the one set here.

BXB_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM         = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(abspath $(BXB_SYN_DIR)/bxb.sdc)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros found in the netlist
# ----------------------------------------------------------------------------
BXB_MACROS := $(sort $(shell grep -o -h -E '\b(fakeram7|fakeregfile)_[0-9]+x[0-9]+\b' \
                $(SYNTH_NETLIST_FILES) 2> /dev/null))

export ADDITIONAL_LEFS  = $(foreach macro,$(BXB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(BXB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO ?= 2 2
export POST_MACRO_PLACE_TCL = $(abspath $(BXB_SYN_DIR)/pnr_macro_pins.tcl)
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(abspath $(BXB_SYN_DIR)/corner_metrics.tcl)
