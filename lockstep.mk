# Lockstep controller targets, included by the Makefile. The block builds and tests without
# Raglan-VPU's RTL.

LKS_TOP := rgv_lks_top
LKS_RTL_DIR := $(RTL_DIR)/lks
LKS_RTL_F := $(LKS_RTL_DIR)/rgv_lks.f
LKS_CHECKERS_F := dv/lks/checkers/checkers.f
LKS_PYPATH := $(CURDIR)/dv:$(CURDIR)/dv/lks/tests
LKS_CASES_BUILD := $(CURDIR)/$(BUILD)/lks-cases

.PHONY: lks-lint lks-elab lks-test lks-test-model lks-test-unit lks-test-top lks-cases \
	lks-model lks-mutants lks-mutants-draw lks-synth lks-pnr lks-pnr-synth lks-pnr-layout lks-pnr-summary lks-pnr-equiv \
	lks-pnr-gate lks-gate-reset lks-gate-test

# LINT
# The bound checkers are modules of their own, which Verilator counts as further tops (MULTITOP).
lks-lint:
	verilator --lint-only -Wall -I$(LKS_RTL_DIR) -F $(LKS_RTL_F) --top-module $(LKS_TOP)
	verilator --lint-only -Wall -Wno-MULTITOP -I$(LKS_RTL_DIR) -F $(LKS_RTL_F) -F $(LKS_CHECKERS_F) --top-module $(LKS_TOP)
	slang -q -I$(LKS_RTL_DIR) -F $(LKS_RTL_F) --top $(LKS_TOP)
	slang -q -I$(LKS_RTL_DIR) -F $(LKS_RTL_F) -F $(LKS_CHECKERS_F) --top $(LKS_TOP)

# ELABORATION RULES
lks-elab:
	$(call elab_check,$(LKS_TOP),$(LKS_RTL_F))

# TESTS
lks-test: lks-test-model lks-test-unit lks-test-top

lks-cases:
	$(PYTHON) -m dv.lks.model.build_cases --build $(LKS_CASES_BUILD)

# the core model against the reference simulator, then the models' own tests
lks-test-model: lks-cases
	$(PYTHON) -m dv.lks.model.qemu_compare --build $(LKS_CASES_BUILD)
	LKS_CASES_BUILD=$(LKS_CASES_BUILD) $(PYTHON) -m pytest -q -p no:cacheprovider dv/lks/model

LKS_UNITS := stb

lks-test-unit: $(addprefix lks-test-unit-,$(LKS_UNITS))

# The upset cases deposit into check words and voted copies throughout the run, so their module turns
# the checker's checks on stored copies and words off for the whole run with +lks_upsets.
lks-test-unit-stb:
	$(call cocotb_run,$(BUILD)/lks-unit/stb,rgv_lks_stb,test_lks_stb,$(CURDIR)/dv/lks/unit/stb:$(LKS_PYPATH),$(LKS_RTL_F) dv/lks/checkers/rgv_lks_stb_chk.sv,)
	$(call cocotb_run,$(BUILD)/lks-unit/stb-upsets,rgv_lks_stb,test_lks_stb_upsets,$(CURDIR)/dv/lks/unit/stb:$(LKS_PYPATH),$(LKS_RTL_F) dv/lks/checkers/rgv_lks_stb_chk.sv,+lks_upsets)

LKS_TOP_TESTS := smoke programs memory recovery upsets io regs reset review random targets findings

lks-test-top: lks-cases $(addprefix lks-test-top-,$(LKS_TOP_TESTS))

LKS_KNOWN_FAILURES := $(CURDIR)/dv/lks/tests/known_failures.txt

# the core model's reference runner imports the ELF loader from the repository root
lks-test-top-%: lks-cases
	LKS_CASES_BUILD=$(LKS_CASES_BUILD) SEED=$(SEED) KNOWN_FAILURES=$(LKS_KNOWN_FAILURES) \
	$(call cocotb_run,$(BUILD)/lks-top/$*,$(LKS_TOP),test_lks_$*,$(CURDIR):$(LKS_PYPATH),$(LKS_RTL_F) $(LKS_CHECKERS_F),$(LKS_TOP_OPTIONS))

# PROTOCOL MODELS
# The release and rollback rules in Murphi, outside CI.
lks-model:
	$(PYTHON) dv/lks/murphi/run.py --build $(BUILD)/lks-model

# MUTANTS
# Each row is applied to a copy of rtl/, which its test reads through RTL_DIR.
LKS_MUTANT_TABLE := dv/lks/mutants/mutants.tsv
LKS_MUTANT_COUNT ?= 30

# adds LKS_MUTANT_COUNT rows drawn on LKS_MUTANT_SEED, which goes into dv/lks/mutants/draws.tsv with them
lks-mutants-draw:
	test -n "$(LKS_MUTANT_SEED)" || { echo "set LKS_MUTANT_SEED"; exit 1; }
	$(PYTHON) dv/mutants/draw.py --table $(LKS_MUTANT_TABLE) --units dv/lks/mutants/units.tsv \
		--count $(LKS_MUTANT_COUNT) --seed $(LKS_MUTANT_SEED)

lks-mutants:
	$(PYTHON) dv/mutants/run.py --table $(LKS_MUTANT_TABLE) --build $(BUILD)/lks-mutants --jobs $(JOBS)

# SYNTHESIS
lks-synth:
	$(TOOLS_DIR)synth-block $(LKS_TOP) $(LKS_RTL_F) $(CLOCK_PERIOD) $(BUILD)/lks-synth syn/rgv_lks_top.sdc syn/lks_stages.tcl
	grep -A2 "^== stage" $(BUILD)/lks-synth/$(LKS_TOP).log

# LAYOUT
# The block is synthesized with its own constraints and laid out flat, in one piece, at both corners.
LKS_PNR_BUILD := $(BUILD)/pnr-lks
LKS_PNR_DIR := $(LKS_PNR_BUILD)/$(LKS_TOP)
LKS_PNR_NETLIST := $(LKS_PNR_DIR)/layout/results/asap7/$(LKS_TOP)/base/6_final.v

lks-pnr:
	$(MAKE) --no-print-directory lks-pnr-synth
	$(MAKE) --no-print-directory lks-pnr-layout
	$(MAKE) --no-print-directory lks-pnr-summary

lks-pnr-synth:
	$(call block_synth,$(LKS_TOP),$(LKS_RTL_F),syn/rgv_lks_top.sdc,$(LKS_PNR_DIR)/synth)

lks-pnr-layout:
	$(call block_layout,$(LKS_TOP),$(LKS_PNR_DIR)/synth/$(LKS_TOP).v,pnr/lks_config.mk,$(LKS_PNR_DIR)/layout,$(PNR_CORES))

lks-pnr-summary:
	$(PYTHON) pnr/summary.py --build $(LKS_PNR_BUILD) --period $(CLOCK_PERIOD) --paths $(LKS_TOP)

lks-pnr-equiv:
	$(call block_equiv,$(LKS_TOP),$(LKS_PNR_DIR)/synth,$(LKS_PNR_NETLIST),$(LKS_PNR_DIR)/equiv,$(EQUIV_WALL))

# GATE-LEVEL SIMULATION
# A full-size netlist with the ASAP7 cell models, started from X: that of make lks-synth unless
# LKS_GATE_NETLIST names another, such as the routed one of make lks-pnr ($(LKS_PNR_NETLIST)).
LKS_GATE_NETLIST ?= $(BUILD)/lks-synth/$(LKS_TOP).v
lks_gate_run = LKS_CASES_BUILD=$(LKS_CASES_BUILD) SEED=$(SEED) \
	$(call cocotb_run,$(BUILD)/lks-gate/$(1),$(LKS_TOP),$(2),$(CURDIR):$(LKS_PYPATH),$(LKS_GATE_NETLIST) $(GATE_CELLS),$(GATE_SIM_OPTIONS))

$(BUILD)/lks-synth/$(LKS_TOP).v:
	$(MAKE) --no-print-directory lks-synth

lks-gate-reset: $(LKS_GATE_NETLIST)
	$(call lks_gate_run,reset,test_lks_gate_reset)

lks-gate-test: $(LKS_GATE_NETLIST) lks-cases
	$(call lks_gate_run,smoke,test_lks_gate_smoke)

lks-pnr-gate:
	$(MAKE) --no-print-directory lks-gate-reset lks-gate-test LKS_GATE_NETLIST=$(LKS_PNR_NETLIST)
