# Layout of the whole design in one piece, from its synthesized netlist (SYNTH_NETLIST_FILES)
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_DIR)asap7.mk

export DESIGN_NAME = rgv_top
export DESIGN_NICKNAME = rgv_top
export SDC_FILE = $(PNR_DIR)../syn/rgv_top.sdc
export STAGE_REPORT_TCL = $(PNR_DIR)../syn/stages.tcl
