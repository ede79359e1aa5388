# Commands of the simulator and the synthesis tool, included by the Makefile

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# cocotb on the simulator: $(call cocotb_run,BUILD,TOP,MODULE,PYTHONPATH,SOURCES,OPTIONS)
cocotb_run = $(TOOLS_DIR)cocotb-run $(1) $(2) $(3) $(4) $(5) -- $(6)

# every flop starts from a seeded random value
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# design rule check of the whole design: no latch, loop, undriven or multiply driven net
elab_check = gatesyn lint --top $(1) --rules chip --no-latches -F $(2)

# LAYOUT AND NETLIST CHECKS
# one block at the ASAP7 slow corner, with the reference and stages for the equivalence check
block_synth = $(TOOLS_DIR)block-synth $(1) $(2) $(3) $(4)
# place and route of a synthesized block under OpenROAD-flow-scripts
block_layout = $(TOOLS_DIR)layout-block $(1) $(2) $(3) $(4) $(5)
# equivalence of a routed netlist and its RTL: $(call block_equiv,BLOCK,SYNTH_DIR,NETLIST,OUT_DIR,WALL_SECONDS)
block_equiv = $(TOOLS_DIR)equiv-block $(1) $(2) $(3) $(4) $(5)
# a netlist on the simulator: four-state from X with the kit's cell models, no timing checks
GATE_SIM_OPTIONS = -nospecify
