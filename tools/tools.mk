# Tool commands for the make targets: simulator (Poppy), synthesis (gatesyn).

SIM := poppy sim
# Each run keeps to one thread, because the tests already fill every job
# slot. With its default threads Poppy took about 40 % more CPU time for the
# same wall time.
SIM_OPTS := --timescale 1ns/1ps --threads 1 --build-threads 1
SIM_RANDOM_INIT = --two-state=random:$(2) --two-state-module $(1)

# Tests of one bench reuse its compiled image from this folder. Poppy keys an
# image by the source paths and options and compiles again when a source has
# changed. Runs with a random initial state compile every time.
SIM_CACHE = --cache $(BUILD)/sim-cache

SYNTH := gatesyn
SYNTH_LINT_OPTS := --rules chip --no-latches --check-all

# Models of the SRAM macros are trusted and not judged by the structural check.
SYNTH_MACRO_MODELS := $(wildcard $(ROOT)/rtl/sim/fakeram*.v)

# $(1) test name: run it in $(BUILD)/$(1)
define sim_run
cd $(BUILD)/$(1) && $(SIM) $(SIM_OPTS) $(SIM_CACHE) $(addprefix -F $(ROOT)/,$($(1).files)) --top $($(1).top) --seed $(or $($(1).seed),$(SEED)) $(if $($(1).random_init),$(call SIM_RANDOM_INIT,$($(1).random_init),$(or $($(1).seed),$(SEED)))) $($(1).args)
endef

# $(1) top module, $(2) file list: structural checks on the whole design
define elab_run
$(SYNTH) lint --top $(1) $(SYNTH_LINT_OPTS) $(addprefix --ours ,$(SYNTH_MACRO_MODELS)) -F $(2)
endef

include tools/synth.mk
include tools/eqcheck.mk
include tools/gl.mk
include tools/pnr.mk
