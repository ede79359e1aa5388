# Raglan-VPU build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
RTL_DIR ?= rtl
SEED ?= 1
PYTHON ?= python3

include tools/tools.mk

TOP := rgv_top
RTL_F := $(RTL_DIR)/rgv.f
CHECKERS_F := dv/checkers/checkers.f
PYPATH := $(CURDIR)/dv:$(CURDIR)/dv/tests
CASES_BUILD := $(CURDIR)/$(BUILD)/cases

.PHONY: all ci lint lint-verilator lint-slang test test-model test-unit test-top elab \
	cases mutants mutants-draw clean

all: ci
ci: lint test elab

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
test: test-model test-unit test-top

cases:
	$(PYTHON) dv/model/build_cases.py --out $(CASES_BUILD)

test-model: cases
	cd dv && $(PYTHON) -m pytest -q -p no:cacheprovider model --cases $(CASES_BUILD)

# unit tests: name, top level, test module, sources
UNIT_TESTS := \
	issue:rgv_issue:test_issue:$(RTL_DIR)/rgv_issue.f \
	vrf:rgv_vrf:test_vrf:$(RTL_DIR)/rgv_vrf.f \
	sb:rgv_sb:test_sb:$(RTL_DIR)/rgv_sb.f \
	cmt:rgv_cmt:test_cmt:$(RTL_DIR)/rgv_cmt.f \
	alu:rgv_alu:test_alu:$(RTL_DIR)/rgv_alu.f \
	mul:rgv_mul:test_mul:$(RTL_DIR)/rgv_mul.f

unit_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(UNIT_TESTS))))

test-unit: $(addprefix test-unit-,$(foreach t,$(UNIT_TESTS),$(firstword $(subst :, ,$(t)))))

test-unit-%:
	$(call cocotb_run,$(BUILD)/unit/$*,$(call unit_field,$*,2),$(call unit_field,$*,3),$(CURDIR)/dv/unit/$*:$(PYPATH),$(call unit_field,$*,4) $(CHECKERS_F),)

# top-level tests
TOP_TESTS := smoke random programs targets reset review

test-top: cases $(addprefix test-top-,$(TOP_TESTS)) test-top-random-init

test-top-%:
	CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) \
	$(call cocotb_run,$(BUILD)/top/$*,$(TOP),test_top_$*,$(PYPATH),$(RTL_F) $(CHECKERS_F),)

# the smoke test again with every flop starting from a random value
test-top-random-init: cases
	CASES_BUILD=$(CASES_BUILD) SEED=$(SEED) \
	$(call cocotb_run,$(BUILD)/top/random_init,$(TOP),test_top_smoke,$(PYPATH),$(RTL_F) $(CHECKERS_F),$(call SIM_RANDOM_INIT,$(SEED)))

# MUTANTS
MUTANT_TABLE := dv/mutants/mutants.tsv

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
