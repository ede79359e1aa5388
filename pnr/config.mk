# Layout of one unit, named by BLOCK, from its synthesized netlist (SYNTH_NETLIST_FILES)
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export SDC_FILE = $(PNR_DIR)block.sdc

# CORNERS
# The netlist is built at the slow corner; hold is repaired and checked at the fast one too.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
