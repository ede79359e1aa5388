# Raglan-VPU build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
RTL_DIR ?= rtl
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk

TOP := rgv_top
RTL_F := $(RTL_DIR)/rgv.f
CHECKERS_F := dv/checkers/checkers.f
PYPATH := $(CURDIR)/dv:$(CURDIR)/dv/tests
CASES_BUILD := $(CURDIR)/$(BUILD)/cases

.PHONY: all ci lint lint-verilator lint-slang test test-model test-unit test-top elab \
	cases mutants mutants-draw mutants-equiv formal formal-faults synth test-verilator clean

all: ci
ci: lint test elab formal mutants

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Wno-MULTITOP -I$(RTL_DIR) -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall -Wno-MULTITOP -I$(RTL_DIR) -F $(RTL_F) -F $(CHECKERS_F) --top-module $(TOP)

lint-slang:
	slang -q -I$(RTL_DIR) -F $(RTL_F) --top $(TOP)
	slang -q -I$(RTL_DIR) -F $(RTL_F) -F $(CHECKERS_F) --top $(TOP)

# ELABORATION RULES
elab:
	$(call elab_check,$(TOP),$(RTL_F))

# TESTS
test: test-model test-unit test-top test-verilator

cases:
	$(PYTHON) -m dv.model.build_cases --build $(CASES_BUILD)

# the model against the reference simulator, then its own unit tests
test-model: cases
	$(PYTHON) -m dv.model.qemu_compare --build $(CASES_BUILD)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# unit tests: each runs one unit with its bound checker
UNITS := issue issue-sweep secded vrf sb sb-upset sb-small sb-small-upset cmt alu mul rdp lsu
SB_SMALL := -G NREG=8 -G EGS=2

unit_run = $(call cocotb_run,$(BUILD)/unit/$(1),$(2),$(3),$(CURDIR)/dv/unit/$(4):$(PYPATH),$(5),$(6))

test-unit: $(addprefix test-unit-,$(UNITS))

test-unit-issue:
	$(call unit_run,issue,rgv_issue,test_issue,issue,$(RTL_DIR)/rgv_issue.f dv/checkers/rgv_issue_chk.sv dv/checkers/rgv_iq_chk.sv,)
test-unit-issue-sweep:
	$(call unit_run,issue_sweep,rgv_issue,test_issue_sweep,issue,$(RTL_DIR)/rgv_issue.f dv/checkers/rgv_issue_chk.sv dv/checkers/rgv_iq_chk.sv,)
# every case of the sweep, outside CI
test-unit-issue-sweep-full:
	RGV_SWEEP=full $(call unit_run,issue_sweep_full,rgv_issue,test_issue_sweep,issue,$(RTL_DIR)/rgv_issue.f dv/checkers/rgv_issue_chk.sv dv/checkers/rgv_iq_chk.sv,)
test-unit-secded:
	$(call unit_run,secded,tb_secded,test_secded,vrf,$(RTL_DIR)/rgv_secded.f dv/unit/vrf/tb_secded.v,)
test-unit-vrf:
	$(call unit_run,vrf,rgv_vrf,test_vrf,vrf,$(RTL_DIR)/rgv_vrf.f dv/checkers/rgv_vrf_chk.sv,)
test-unit-sb:
	$(call unit_run,sb,rgv_sb,test_sb,sb,$(RTL_DIR)/rgv_sb.f dv/checkers/rgv_sb_chk.sv,)
test-unit-sb-upset:
	$(call unit_run,sb_upset,rgv_sb,test_sb_upset,sb,$(RTL_DIR)/rgv_sb.f dv/checkers/rgv_sb_chk.sv,+rgv_upsets)
test-unit-sb-small:
	$(call unit_run,sb_small,rgv_sb,test_sb,sb,$(RTL_DIR)/rgv_sb.f dv/checkers/rgv_sb_chk.sv,$(SB_SMALL))
test-unit-sb-small-upset:
	$(call unit_run,sb_small_upset,rgv_sb,test_sb_upset,sb,$(RTL_DIR)/rgv_sb.f dv/checkers/rgv_sb_chk.sv,$(SB_SMALL) +rgv_upsets)
test-unit-cmt:
	$(call unit_run,cmt,rgv_cmt,test_cmt,cmt,$(RTL_DIR)/rgv_cmt.f dv/checkers/rgv_cmt_chk.sv,)
test-unit-alu:
	$(call unit_run,alu,rgv_alu,test_rgv_alu,alu,$(RTL_DIR)/rgv_alu.f dv/checkers/rgv_alu_chk.sv,)
test-unit-mul:
	$(call unit_run,mul,rgv_mul,test_rgv_mul,mul,$(RTL_DIR)/rgv_mul.f dv/checkers/rgv_mul_chk.sv,)
test-unit-rdp:
	$(call unit_run,rdp,rgv_rdp,test_rdp,rdp,$(RTL_DIR)/rgv_rdp.f dv/checkers/rgv_rdp_chk.sv,)
test-unit-lsu:
	$(call unit_run,lsu,rgv_lsu,test_lsu,lsu,$(RTL_DIR)/rgv_lsu.f dv/checkers/rgv_lsu_chk.sv,)

# top-level tests
TOP_TESTS := smoke random programs targets reset review mulrdp config radiation memory

test-top: cases $(addprefix test-top-,$(TOP_TESTS)) test-top-random-init

test-top-%: cases
	CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) \
	$(call cocotb_run,$(BUILD)/top/$*,$(TOP),test_top_$(or $(TOP_MODULE),$*),$(PYPATH),$(RTL_F) $(CHECKERS_F),$(TOP_OPTIONS))

# deposits of upsets break the checkers' no-upset invariants on purpose
test-top-radiation: TOP_OPTIONS = +rgv_upsets

# the smoke test again with every flop starting from a random value
test-top-random-init: TOP_MODULE = smoke
test-top-random-init: TOP_OPTIONS = $(call SIM_RANDOM_INIT,$(SEED),$(TOP))

# the same testbench on Verilator, which later measures line and branch coverage
test-verilator: cases
	CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) PYTHONPATH=$(PYPATH) $(PYTHON) dv/tb/verilator_run.py --top $(TOP) \
	  --build $(BUILD)/verilator --list $(RTL_F) --list $(CHECKERS_F) --pythonpath $(PYPATH) \
	  test_top_smoke test_top_review
	$(PYTHON) dv/tb/judge_results.py $(BUILD)/verilator/results.xml $(BUILD)/verilator

# PROOFS
# Every task must pass. A bounded task states its depth in its proof file.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))

formal:
	$(PYTHON) dv/formal/prove.py $(FORMAL_PROOFS) --rtl $(RTL_DIR) --build $(BUILD)/formal --jobs 3 --timeout 420

# each proof must fail on its own planted fault, outside CI
formal-faults:
	$(PYTHON) dv/formal/prove.py --faults dv/formal/faults.tsv --rtl $(RTL_DIR) --build $(BUILD)/formal-faults --timeout 420

# MUTANTS
MUTANT_TABLE := dv/mutants/mutants.tsv

# the equivalence proofs of the rows marked equivalent
mutants-equiv:
	$(PYTHON) dv/mutants/equiv/equiv.py --rtl $(RTL_DIR) --build $(BUILD)/mutants-equiv

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# The whole design at the slow corner, with the per-stage worst paths.
synth:
	$(TOOLS_DIR)synth-block $(TOP) $(RTL_F) 2500 $(BUILD)/synth syn/rgv_top.sdc syn/stages.tcl
	grep -A2 "^== stage" $(BUILD)/synth/$(TOP).log
	@flops=$$(awk '/^module rgv_sb_copy/,/^endmodule/' $(BUILD)/synth/$(TOP).v | grep -cE '^ +DFF'); \
	echo "scoreboard flops $$flops, expected 864"; test "$$flops" -eq 864
