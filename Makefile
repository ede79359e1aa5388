# Raglan-VPU build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
RTL_DIR ?= rtl
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

# 400 MHz, the clock shared with the scalar core
CLOCK_PERIOD := 2500

include tools/tools.mk
include lockstep.mk

TOP := rgv_top
RTL_F := $(RTL_DIR)/rgv.f
CHECKERS_F := dv/checkers/checkers.f
COVER_F := dv/checkers/cover.f
PYPATH := $(CURDIR)/dv:$(CURDIR)/dv/tests
CASES_BUILD := $(CURDIR)/$(BUILD)/cases

.PHONY: all ci lint lint-verilator lint-slang test test-model test-unit test-top elab \
	cases mutants mutants-draw mutants-equiv formal formal-faults synth test-verilator coverage coverage-build \
	clean pnr pnr-top pnr-top-synth pnr-top-layout pnr-top-summary pnr-top-equiv pnr-top-gate gate-test gate-reset

all: ci
ci: lint test elab formal mutants coverage

# LINT
lint: lint-verilator lint-slang lks-lint

lint-verilator:
	verilator --lint-only -Wall -Wno-MULTITOP -I$(RTL_DIR) -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall -Wno-MULTITOP -I$(RTL_DIR) -F $(RTL_F) -F $(CHECKERS_F) --top-module $(TOP)

lint-slang:
	slang -q -I$(RTL_DIR) -F $(RTL_F) --top $(TOP)
	slang -q -I$(RTL_DIR) -F $(RTL_F) -F $(CHECKERS_F) --top $(TOP)
	slang -q -I$(RTL_DIR) -F $(RTL_F) -F $(CHECKERS_F) -F $(COVER_F) --top $(TOP)

# ELABORATION RULES
elab: lks-elab
	$(call elab_check,$(TOP),$(RTL_F))

# TESTS
test: test-model test-unit test-top test-verilator lks-test

cases:
	$(PYTHON) -m dv.model.build_cases --build $(CASES_BUILD)

# the model against the reference simulator, then its own unit tests
test-model: cases
	$(PYTHON) -m dv.model.qemu_compare --build $(CASES_BUILD)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# unit tests: each runs one unit with its bound checker
UNITS := issue issue-sweep secded vrf sb sb-upset sb-small sb-small-upset cmt alu mul rdp lsu
SB_SMALL := -G NREG=8 -G EGS=2
UNIT_CHK := dv/checkers/rgv_unit_chk.sv
COPIES_CHK := dv/checkers/rgv_copies_chk.sv
SB_CHK := $(COPIES_CHK) dv/checkers/rgv_sb_chk.sv
WAR_CHK := $(COPIES_CHK) dv/checkers/rgv_war_chk.sv
CTX_CHK := dv/checkers/rgv_ctx_chk.sv

unit_run = $(call cocotb_run,$(BUILD)/unit/$(1),$(2),$(3),$(CURDIR)/dv/unit/$(4):$(PYPATH),$(5),$(6))

test-unit: $(addprefix test-unit-,$(UNITS))

test-unit-issue:
	$(call unit_run,issue,rgv_issue,test_issue,issue,$(RTL_DIR)/rgv_issue.f dv/checkers/rgv_issue_chk.sv dv/checkers/rgv_iq_chk.sv dv/checkers/rgv_hazard_chk.sv,)
test-unit-issue-sweep:
	$(call unit_run,issue_sweep,rgv_issue,test_issue_sweep,issue,$(RTL_DIR)/rgv_issue.f dv/checkers/rgv_issue_chk.sv dv/checkers/rgv_iq_chk.sv dv/checkers/rgv_hazard_chk.sv,)
# every case of the sweep, outside CI
test-unit-issue-sweep-full:
	RGV_SWEEP=full $(call unit_run,issue_sweep_full,rgv_issue,test_issue_sweep,issue,$(RTL_DIR)/rgv_issue.f dv/checkers/rgv_issue_chk.sv dv/checkers/rgv_iq_chk.sv dv/checkers/rgv_hazard_chk.sv,)
test-unit-secded:
	$(call unit_run,secded,tb_secded,test_secded,vrf,$(RTL_DIR)/rgv_secded.f dv/unit/vrf/tb_secded.v,)
test-unit-vrf:
	$(call unit_run,vrf,rgv_vrf,test_vrf,vrf,$(RTL_DIR)/rgv_vrf.f dv/checkers/rgv_vrf_chk.sv,)
test-unit-sb:
	$(call unit_run,sb,rgv_sb,test_sb,sb,$(RTL_DIR)/rgv_sb.f $(SB_CHK),)
# The upset benches deposit into the copies in almost every cycle, so the
# checker's parity and count checks stay off for the whole run.
test-unit-sb-upset:
	$(call unit_run,sb_upset,rgv_sb,test_sb_upset,sb,$(RTL_DIR)/rgv_sb.f $(SB_CHK),+rgv_upsets)
test-unit-sb-small:
	$(call unit_run,sb_small,rgv_sb,test_sb,sb,$(RTL_DIR)/rgv_sb.f $(SB_CHK),$(SB_SMALL))
test-unit-sb-small-upset:
	$(call unit_run,sb_small_upset,rgv_sb,test_sb_upset,sb,$(RTL_DIR)/rgv_sb.f $(SB_CHK),$(SB_SMALL) +rgv_upsets)
test-unit-cmt:
	$(call unit_run,cmt,rgv_cmt,test_cmt,cmt,$(RTL_DIR)/rgv_cmt.f dv/checkers/rgv_cmt_chk.sv,)
test-unit-alu:
	$(call unit_run,alu,rgv_alu,test_rgv_alu,alu,$(RTL_DIR)/rgv_alu.f $(UNIT_CHK) $(CTX_CHK) $(WAR_CHK) dv/checkers/rgv_alu_chk.sv,)
test-unit-mul:
	$(call unit_run,mul,rgv_mul,test_rgv_mul,mul,$(RTL_DIR)/rgv_mul.f $(UNIT_CHK) $(CTX_CHK) $(WAR_CHK) dv/checkers/rgv_mul_chk.sv,)
test-unit-rdp:
	$(call unit_run,rdp,rgv_rdp,test_rdp,rdp,$(RTL_DIR)/rgv_rdp.f $(UNIT_CHK) dv/checkers/rgv_rdp_chk.sv,)
test-unit-lsu:
	$(call unit_run,lsu,rgv_lsu,test_lsu,lsu,$(RTL_DIR)/rgv_lsu.f dv/checkers/rgv_lsu_chk.sv,)

# top-level tests
TOP_TESTS := smoke random programs targets reset review mulrdp config radiation memory regress dispatch tail chain grant

test-top: cases $(addprefix test-top-,$(TOP_TESTS)) test-top-random-init

test-top-%: cases
	CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) \
	$(call cocotb_run,$(BUILD)/top/$*,$(TOP),test_top_$(or $(TOP_MODULE),$*),$(PYPATH),$(RTL_F) $(CHECKERS_F),$(TOP_OPTIONS))

# the smoke test again with every flop starting from a random value
test-top-random-init: TOP_MODULE = smoke
test-top-random-init: TOP_OPTIONS = $(call SIM_RANDOM_INIT,$(SEED),$(TOP))

# the same testbench on Verilator
VERILATOR_RUN := $(PYTHON) dv/tb/verilator_run.py
VERILATOR_JOBS ?= 3

test-verilator: cases
	$(VERILATOR_RUN) build --top $(TOP) --build $(BUILD)/verilator --list $(RTL_F) --list $(CHECKERS_F) \
	  --include $(RTL_DIR) --jobs $(VERILATOR_JOBS) > $(BUILD)/verilator.log 2>&1 || { tail -20 $(BUILD)/verilator.log; exit 1; }
	status=0; CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) $(VERILATOR_RUN) run --top $(TOP) --build $(BUILD)/verilator \
	  --pythonpath $(PYPATH) --results $(BUILD)/verilator/results.xml test_top_smoke test_top_review \
	  >> $(BUILD)/verilator.log 2>&1 || status=$$?; \
	$(PYTHON) dv/tb/judge_results.py $(BUILD)/verilator/results.xml $(BUILD)/verilator.log; \
	test $$status -eq 0 || { echo "simulator exited with status $$status"; exit 1; }

# COVERAGE
# Every top-level test module runs on one Verilator build with line, branch
# and cover-group counters, and so does each unit test that reaches lines the
# top-level tests miss. Each run writes its own data file, and the report
# merges them and judges the floors and the cover points.
COV_DIR := $(BUILD)/coverage
COV_TESTS := smoke random programs targets reset review mulrdp config radiation memory tail chain cover grant
COV_UNITS := lsu
COV_DATA := $(foreach test,$(COV_TESTS),$(COV_DIR)/data/top_$(test).dat) \
	$(foreach unit,$(COV_UNITS),$(COV_DIR)/data/unit_$(unit).dat)
COV_FLOOR := 90

.PHONY: $(COV_DATA)

coverage: $(COV_DATA)
	$(PYTHON) dv/coverage/report.py --rtl $(RTL_DIR) --floor $(COV_FLOOR) \
	  --exclusions dv/coverage/exclusions.tsv --known dv/coverage/known_unhit.tsv \
	  --merged $(COV_DIR)/merged.dat --annotate $(COV_DIR)/annotated --uncovered $(COV_DIR)/uncovered.txt \
	  $(COV_DATA) | tee $(COV_DIR)/report.txt

# $(call cov_build,TOP,FOLDER,LISTS)
cov_build = $(VERILATOR_RUN) build --top $(1) --build $(2) $(foreach list,$(3),--list $(list)) \
	--include $(RTL_DIR) --coverage --jobs $(VERILATOR_JOBS) > $(2).log 2>&1 || { tail -20 $(2).log; exit 1; }

# $(call cov_run,NAME,TOP,BUILD,PYTHONPATH,MODULE,OPTIONS): the test module writes $@
cov_run = status=0; CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) $(VERILATOR_RUN) run --top $(2) --build $(3) \
	--work $(COV_DIR)/run/$(1) --pythonpath $(4) --results $(COV_DIR)/run/$(1)/results.xml \
	--coverage-file $@ $(6) $(5) > $(COV_DIR)/run/$(1)/sim.log 2>&1 || status=$$?; \
	$(PYTHON) dv/tb/judge_results.py $(COV_DIR)/run/$(1)/results.xml $(COV_DIR)/run/$(1)/sim.log | sed 's/^/$(1): /'; \
	test $$status -eq 0 || { echo "$(1): simulator exited with status $$status"; exit 1; }

coverage-build: cases
	mkdir -p $(COV_DIR)
	$(call cov_build,$(TOP),$(COV_DIR)/top,$(RTL_F) $(CHECKERS_F) $(COVER_F))

$(filter $(COV_DIR)/data/top_%,$(COV_DATA)): $(COV_DIR)/data/top_%.dat: coverage-build
	mkdir -p $(COV_DIR)/data $(COV_DIR)/run/top_$*
	$(call cov_run,top_$*,$(TOP),$(COV_DIR)/top,$(PYPATH),test_top_$*,$(COV_OPTIONS_$*))

$(filter $(COV_DIR)/data/unit_%,$(COV_DATA)): $(COV_DIR)/data/unit_%.dat:
	mkdir -p $(COV_DIR)/data $(COV_DIR)/run/unit_$*
	$(call cov_build,rgv_$*,$(COV_DIR)/unit_$*,$(RTL_DIR)/rgv_$*.f dv/checkers/rgv_$*_chk.sv)
	$(call cov_run,unit_$*,rgv_$*,$(COV_DIR)/unit_$*,$(CURDIR)/dv/unit/$*:$(PYPATH),test_$*,)

# PROOFS
# Every task must pass. A bounded task states its depth in its proof file.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))

formal:
	$(PYTHON) dv/formal/prove.py $(FORMAL_PROOFS) --rtl $(RTL_DIR) --build $(BUILD)/formal --jobs 3 --timeout 2400

# each proof must fail on its own planted fault, outside CI
formal-faults:
	$(PYTHON) dv/formal/prove.py --faults dv/formal/faults.tsv --rtl $(RTL_DIR) --build $(BUILD)/formal-faults --timeout 1200

# MUTANTS
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_COUNT ?= 60

# adds MUTANT_COUNT rows drawn on MUTANT_SEED, which goes into dv/mutants/draws.tsv with them
mutants-draw:
	test -n "$(MUTANT_SEED)" || { echo "set MUTANT_SEED"; exit 1; }
	$(PYTHON) dv/mutants/draw.py --table $(MUTANT_TABLE) --count $(MUTANT_COUNT) --seed $(MUTANT_SEED)

# the equivalence proofs of the rows marked equivalent
mutants-equiv:
	$(PYTHON) dv/mutants/equiv/equiv.py --rtl $(RTL_DIR) --build $(BUILD)/mutants-equiv

mutants: lks-mutants
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# Each block at the slow corner, with the per-stage worst paths before repair, a diagnostic that
# make pnr signs off.
synth: lks-synth
	$(TOOLS_DIR)synth-block $(TOP) $(RTL_F) $(CLOCK_PERIOD) $(BUILD)/synth syn/rgv_top.sdc syn/stages.tcl
	grep -A2 "^== stage" $(BUILD)/synth/$(TOP).log
	@flops=$$(awk '/^module rgv_sb_copy/,/^endmodule/' $(BUILD)/synth/$(TOP).v | grep -cE '^ +DFF'); \
	echo "scoreboard flops $$flops, expected 864"; test "$$flops" -eq 864
	@flops=$$(grep -cE '^ +DFF[^ ]* .*u_war\.g_copy\[' $(BUILD)/synth/$(TOP).v); \
	echo "WAR record flops $$flops, expected 216"; test "$$flops" -eq 216

# LAYOUT
# The whole design is synthesized with the top-level SDC and laid out flat in one piece, at both
# corners, on PNR_CORES threads. The summary fails on any missing report or violation.
PNR_CORES ?= 4
PNR_TOP_BUILD := $(BUILD)/pnr-top
PNR_TOP_DIR := $(PNR_TOP_BUILD)/$(TOP)
PNR_TOP_NETLIST := $(PNR_TOP_DIR)/layout/results/asap7/$(TOP)/base/6_final.v

pnr-top:
	$(MAKE) --no-print-directory pnr-top-synth
	$(MAKE) --no-print-directory pnr-top-layout
	$(MAKE) --no-print-directory pnr-top-summary

pnr-top-synth:
	$(call block_synth,$(TOP),$(RTL_F),syn/rgv_top.sdc,$(PNR_TOP_DIR)/synth)

pnr-top-layout:
	$(call block_layout,$(TOP),$(PNR_TOP_DIR)/synth/$(TOP).v,pnr/config.mk,$(PNR_TOP_DIR)/layout,$(PNR_CORES))

pnr-top-summary:
	$(PYTHON) pnr/summary.py --build $(PNR_TOP_BUILD) --period $(CLOCK_PERIOD) --paths $(TOP)

# The routed netlist against the RTL, after make pnr-top, within EQUIV_WALL seconds
EQUIV_WALL ?= 3600

pnr-top-equiv:
	$(call block_equiv,$(TOP),$(PNR_TOP_DIR)/synth,$(PNR_TOP_NETLIST),$(PNR_TOP_DIR)/equiv,$(EQUIV_WALL))

# RELEASE LAYOUT
# Every block in turn: synthesis and layout with the summary, the equivalence of the routed netlist,
# and the routed netlist from X through reset and through its top-level tests. Each step runs even
# when an earlier one failed, and the target fails at the end if any did.
PNR_STEPS := pnr-top pnr-top-equiv pnr-top-gate lks-pnr lks-pnr-equiv lks-pnr-gate

pnr:
	@failed=""; \
	for step in $(PNR_STEPS); do \
	  echo "== make $$step"; \
	  $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	if [ -n "$$failed" ]; then echo "make pnr failed in:$$failed"; exit 1; fi; \
	echo "make pnr passed: $(PNR_STEPS)"

pnr-top-gate:
	$(MAKE) --no-print-directory gate-reset gate-test GATE_NETLIST=$(PNR_TOP_NETLIST)

# GATE-LEVEL SIMULATION
# A full-size netlist with the ASAP7 cell models, started from X: that of make synth unless
# GATE_NETLIST names another, such as the routed one of make pnr-top ($(PNR_TOP_NETLIST)).
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gate_run = GATE_NETLIST=$(abspath $(GATE_NETLIST)) $(call cocotb_run,$(BUILD)/gate/$(1),$(TOP),$(2),$(PYPATH),$(GATE_NETLIST) $(GATE_CELLS),$(GATE_SIM_OPTIONS))

$(BUILD)/synth/$(TOP).v:
	$(MAKE) --no-print-directory synth

gate-reset: $(GATE_NETLIST)
	$(call gate_run,reset,test_gate_reset)

# the smoke test, then the first single-upset replay case and the chained replay cases, on the netlist
gate-test: $(GATE_NETLIST)
	$(call gate_run,smoke,test_gate_smoke)
	$(call gate_run,radiation,test_gate_radiation)
