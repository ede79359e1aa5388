# Commands of the simulator and the synthesis tool, included by the Makefile

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# cocotb on the simulator: $(call cocotb_run,BUILD,TOP,MODULE,PYTHONPATH,SOURCES,OPTIONS)
cocotb_run = $(TOOLS_DIR)cocotb-run $(1) $(2) $(3) $(4) $(5) -- $(6)

# every flop starts from a seeded random value
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# design rule check of the whole design: no latch, loop, undriven or multiply driven net
elab_check = gatesyn lint --top $(1) --rules chip --no-latches -F $(2)
