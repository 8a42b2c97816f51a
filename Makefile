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

.PHONY: all test lint elab clean list-tests

all: lint test elab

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

clean:
	rm -rf $(BUILD)
