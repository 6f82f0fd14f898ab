export DESIGN_NAME     = port_ref
export DESIGN_NICKNAME = port_ref
export PLATFORM        = asap7

# INPUTS
CASE_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LAYOUT_ROOT := $(abspath $(CASE_ROOT)/../../../..)

export SYNTH_NETLIST_FILES = $(PORT_REF_NETLIST)
export SDC_FILE            = $(CASE_ROOT)/port_ref.sdc

# CORNERS
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
export DIE_AREA  = 0 0 20 20
export CORE_AREA = 2 2 18 18
export PLACE_DENSITY = 0.35

# HOOKS
export PRE_CTS_TCL           = $(LAYOUT_ROOT)/syn/reset_timing.tcl
export POST_CTS_TCL          = $(LAYOUT_ROOT)/syn/cts_reports.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/final_reports.tcl

export NUM_CORES ?= 2
