export DESIGN_NAME     = lw_top
export DESIGN_NICKNAME = lw_top
export PLATFORM        = asap7

# INPUTS
LAYOUT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LAYOUT_NETLIST ?= $(LAYOUT_ROOT)/build/synth/lw_top.v

export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE            = $(LAYOUT_ROOT)/syn/lw_top.sdc

# SRAM MACRO
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macro has one Liberty file, which serves both corners.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 55
export PLACE_DENSITY    ?= 0.65
export MACRO_PLACE_HALO  = 2 2

# HOOKS
export PRE_CTS_TCL           = $(LAYOUT_ROOT)/syn/reset_timing.tcl
export POST_CTS_TCL          = $(LAYOUT_ROOT)/syn/cts_reports.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/final_reports.tcl

export NUM_CORES ?= 6
