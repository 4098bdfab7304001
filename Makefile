# Bancroft-IDD build and verification targets

SHELL      := /bin/bash
BUILD      := build
TOP        := bnc_top
TOP_F      := rtl/bnc_top.f
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SEED       ?= 1

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
TOP_TESTS  := $(sort $(notdir $(basename $(wildcard dv/tests/top/case_*.py))))

.PHONY: all lint test elab model formal mutants chest-compare clean unit-%

all: lint test elab

lint: | $(BUILD)
	$(VERILATOR) --lint-only -Wall -Wno-fatal --top-module $(TOP) rtl/lint.vlt -f $(TOP_F) 2>&1 | tee $(BUILD)/lint_verilator.log; \
	  test $${PIPESTATUS[0]} -eq 0
	! grep -q '^%Warning' $(BUILD)/lint_verilator.log
	slang --top $(TOP) -f $(TOP_F) --error-limit 20 2>&1 | tee $(BUILD)/lint_slang.log; test $${PIPESTATUS[0]} -eq 0
	! grep -q 'warning:' $(BUILD)/lint_slang.log

elab: | $(BUILD)
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "read_slang --ignore-assertions --top $(TOP) -f $(TOP_F); hierarchy -check -top $(TOP); proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

# one unit testbench: build/unit/<name>/result holds PASS or FAIL
unit-%:
	@dv/run_unit.sh $* $(SEED)

test: | $(BUILD)
	@dv/run_tests.sh $(UNIT_TESTS)

model:
	@command -v rumur > /dev/null || { echo "rumur is missing: apt-get install rumur"; exit 1; }
	model/murphi/run.sh

formal:
	formal/run.sh

mutants:
	dv/mutants/run.sh

chest-compare:
	$(PYTHON) dv/model/chest_compare.py

$(BUILD):
	mkdir -p $(BUILD)

clean:
	rm -rf $(BUILD)
