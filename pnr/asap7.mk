# Platform, corners and floorplan shared by every laid-out block

export PLATFORM = asap7

# CORNERS
# The netlist is built at the slow corner; hold is repaired and checked at the fast one too.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
# Registers stay in flip-flops, so the core holds standard cells only.
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# RESET
# The reset input is a false path in the constraints until the clock tree is built.
export POST_CTS_TCL = $(PNR_DIR)reset_timing.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
