# Verilator builds of the benches, with line and user coverage

VL := verilator
VL_GROUPS := 6
VL_OPTS := --cc --exe --main --timing --assert --timescale 1ns/1ps --x-initial unique \
  --output-groups $(VL_GROUPS) -Wno-fatal -Wno-lint -Wno-style
VL_COVER := --coverage-line --coverage-user $(ROOT)/dv/coverage/rtl_only.vlt \
  $(ROOT)/dv/coverage/vl_fatal.cpp -CFLAGS -DVL_USER_FATAL
VL_CXX_OPT := -O1
VL_BIG_LINES := 10000
VL_TIMEOUT := 3600

# Compiler cache of the build folder, where ccache is installed
VL_CCACHE := $(if $(shell command -v ccache),$(BUILD)/vl-ccache)

# Clear to skip the post checks of the tests where only the counts are wanted
VL_POST ?= yes

# Set by the coverage run, which puts each test's cov_args ahead of its own
# plusargs. The first of two equal plusargs is the one a bench reads.
VL_SHORT ?=

# BENCHES
# Tests with the same top module and file lists share one build, named by the
# prefix of the first such test.
vl_prefix = $(firstword $(subst _, ,$(1)))
vl_empty :=
vl_space := $(vl_empty) $(vl_empty)
vl_key = $(subst $(vl_space),+,$(strip $($(1).top) $($(1).files)))

$(foreach t,$(TESTS),$(if $(vl_bench_of.$(call vl_key,$(t))),,\
  $(eval vl_bench_of.$(call vl_key,$(t)) := $(if $(filter $(call vl_prefix,$(t)),$(VL_BENCHES)),$(t),$(call vl_prefix,$(t))))\
  $(eval VL_BENCHES += $(vl_bench_of.$(call vl_key,$(t))))\
  $(eval vl_first.$(vl_bench_of.$(call vl_key,$(t))) := $(t))\
  $(eval vl_top.$(vl_bench_of.$(call vl_key,$(t))) := $($(t).top))))

vl_bench = $(vl_bench_of.$(call vl_key,$(1)))
vl_dir = $(BUILD)/vl-$(call vl_bench,$(1))/$(1)

VL_SOURCES := $(shell find $(ROOT)/rtl $(ROOT)/dv -name '*.v' -o -name '*.vh' -o -name '*.sv' \
  -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' -o -name '*.cpp')

# The model's own makefile runs as a sub-make, so that its compiles share the
# caller's job slots with every other bench and test.
define vl_build
$(BUILD)/vl-$(1)/V$(vl_top.$(1)).mk: $(VL_SOURCES) $(ROOT)/dv/verilator.mk
	@rm -rf $(BUILD)/vl-$(1) && mkdir -p $(BUILD)/vl-$(1)
	@if ! $(VL) $(VL_OPTS) $(VL_COVER) $(addprefix -F $(ROOT)/,$($(vl_first.$(1)).files)) \
	  --top-module $(vl_top.$(1)) -Mdir $(BUILD)/vl-$(1) -o Vbench >$(BUILD)/vl-$(1).log 2>&1; \
	then tail -n 20 $(BUILD)/vl-$(1).log; echo "BROKEN $(1) (log: $(BUILD)/vl-$(1).log)"; rm -f $$@; exit 1; fi

$(BUILD)/vl-$(1)/Vbench: $(BUILD)/vl-$(1)/V$(vl_top.$(1)).mk $(ROOT)/dv/coverage/vl_objs.mk
	@start=$$$$(date +%s); if $(MAKE) --no-print-directory -C $(BUILD)/vl-$(1) -f V$(vl_top.$(1)).mk \
	  -f $(ROOT)/dv/coverage/vl_objs.mk Vbench VL_CXX_OPT=$(VL_CXX_OPT) VL_BIG_LINES=$(VL_BIG_LINES) \
	  VL_CCACHE=$(VL_CCACHE) >>$(BUILD)/vl-$(1).log 2>&1; then times >>$(BUILD)/vl-$(1).log; \
	  echo "BUILT $(1), compiled in $$$$(($$$$(date +%s) - start)) s"; \
	else tail -n 20 $(BUILD)/vl-$(1).log; echo "BROKEN $(1) (log: $(BUILD)/vl-$(1).log)"; exit 1; fi
endef
$(foreach b,$(VL_BENCHES),$(eval $(call vl_build,$(b))))

# A bench can also be named by the prefix of any of its tests
vl-%:
	$(if $(filter $*_%,$(TESTS)),,$(error no tests for bench $*))
	@$(MAKE) --no-print-directory $(BUILD)/vl-$(call vl_bench,$(firstword $(filter $*_%,$(TESTS))))/Vbench

# RUNS
# A companion test named in the pre step runs under Verilator too, into the
# same bench folder, where the test looks for its output. A random start state
# reaches every 4-state variable, not only the unit under test.
vl_pre = $(subst -C $(ROOT) test-,-C $(ROOT) vl-run-,$($(1).pre))

$(foreach t,$(TESTS),$(eval vl-run-$(t): $(BUILD)/vl-$(call vl_bench,$(t))/Vbench))

vl-run-%:
	@$(MAKE) --no-print-directory $(BUILD)/vl-$(call vl_bench,$*)/Vbench
	@rm -rf $(call vl_dir,$*) && mkdir -p $(call vl_dir,$*)
	$(if $($*.pre),cd $(call vl_dir,$*) && $(call vl_pre,$*))
	cd $(call vl_dir,$*) && timeout $(VL_TIMEOUT) ../Vbench +verilator+seed+$(or $($*.seed),$(SEED)) \
	  $(if $($*.random_init),+verilator+rand+reset+2) $(if $(VL_SHORT),$($*.cov_args)) $($*.args)
	$(if $(and $(VL_POST),$($*.post)),cd $(call vl_dir,$*) && $($*.post))
