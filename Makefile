# Chamomile-EP: lint, test, elab and the flows around them

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

# Each testbench folder adds its tests here
TESTS :=
include $(sort $(wildcard dv/tb/*/test.mk))

.PHONY: all ci test lint elab format mutants clean list-tests

all: lint test elab

# The command the CI runs
ci: lint test elab mutants

list-tests:
	@echo $(TESTS)

test:
	@mkdir -p $(BUILD)
	@bash dv/run_tests.sh $(JOBS) $(TESTS)

test-%:
	@rm -rf $(BUILD)/$* && mkdir -p $(BUILD)/$*
	$(if $($*.pre),cd $(BUILD)/$* && $($*.pre))
	$(call sim_run,$*)
	$(if $($*.post),cd $(BUILD)/$* && $($*.post))

# LINT
TOP_F := rtl/cm_top.f
TOP_SIM_F := rtl/cm_top_sim.f
RTL_SRC = $(shell find rtl -name '*.v' -o -name '*.vh')
VERILATOR_LINT := verilator --lint-only -Wall --top-module cm_top
SLANG_LINT := slang --top cm_top -q

lint:
	$(VERILATOR_LINT) rtl/lint_waivers.vlt -F $(TOP_SIM_F)
	$(SLANG_LINT) -F $(TOP_SIM_F)
	verible-verilog-format --verify $(RTL_SRC)

format:
	verible-verilog-format --inplace $(RTL_SRC)

# STRUCTURAL CHECKS
elab:
	$(call elab_run,cm_top,$(TOP_F))

# MUTANTS
# Units whose own tests pass; their rows of dv/mutants/mutants.tsv run in CI.
MUTANT_UNITS := sfe cnd pool hrt rxd ctl txa

mutants:
	@bash dv/mutants/run.sh $(JOBS) $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
