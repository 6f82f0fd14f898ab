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
# The rows are kept at 48% so that hold padding finds room near its ends. Under port
# delays from the ideal clock edge some 16,000 ends needed padding at 55% utilization.
# Under the earlier port clock the sign-off layouts padded some 47,000 ends at 48%, and
# under the reference pin release 1.0 padded 45,056 in clock tree synthesis.
export CORE_UTILIZATION ?= 48
export PLACE_DENSITY    ?= 0.58
export MACRO_PLACE_HALO  = 2 2

# TIMING REPAIR
# Repair works to these margins (ps) at CTS and after global route, because detailed
# routing moved the final figures: the first full-size layout of this RTL, repaired to
# 0 ps, ended at -11.9 ps of setup at WC and -32.2 ps of hold at BC. The targets stay
# 0 ps at both corners, and the margins only make repair stop later.
export SETUP_SLACK_MARGIN ?= 40
export HOLD_SLACK_MARGIN  ?= 50

# HOOKS
export PRE_CTS_TCL           = $(LAYOUT_ROOT)/syn/reset_timing.tcl
export POST_CTS_TCL          = $(LAYOUT_ROOT)/syn/cts_reports.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/final_reports.tcl

export NUM_CORES ?= 6
