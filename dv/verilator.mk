# Verilator builds of the benches, run outside CI for line and branch coverage

VL := verilator
VL_OPTS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -j $(JOBS)

# Coverage options, such as --coverage-line
VL_COVER ?=

# Set to skip the build, so that tests of one bench can run in parallel
VL_BUILT ?=

# Clear to skip the post checks of the tests where only the counts are wanted
VL_POST ?= yes

# A bench takes its file lists and top module from its first test
vl_first = $(firstword $(filter $(1)_%,$(TESTS)))
vl_bench = $(firstword $(subst _, ,$(1)))

vl-%:
	$(if $(call vl_first,$*),,$(error no tests for bench $*))
	@mkdir -p $(BUILD)/vl-$*
	$(VL) $(VL_OPTS) $(VL_COVER) $(addprefix -F $(ROOT)/,$($(call vl_first,$*).files)) \
	  --top-module $($(call vl_first,$*).top) -Mdir $(BUILD)/vl-$* -o Vbench

# A companion test named in the pre step runs under Verilator too, into the
# same bench folder, where the test looks for its output.
vl_pre = $(subst -C $(ROOT) test-,-C $(ROOT) vl-run-,$($(1).pre))

# A random start state reaches every 4-state variable, not only the unit under test
vl-run-%:
	$(if $(VL_BUILT),,@$(MAKE) --no-print-directory vl-$(call vl_bench,$*))
	@rm -rf $(BUILD)/vl-$(call vl_bench,$*)/$* && mkdir -p $(BUILD)/vl-$(call vl_bench,$*)/$*
	$(if $($*.pre),cd $(BUILD)/vl-$(call vl_bench,$*)/$* && $(call vl_pre,$*))
	cd $(BUILD)/vl-$(call vl_bench,$*)/$* && ../Vbench +verilator+seed+$(or $($*.seed),$(SEED)) \
	  $(if $($*.random_init),+verilator+rand+reset+2) $($*.args)
	$(if $(and $(VL_POST),$($*.post)),cd $(BUILD)/vl-$(call vl_bench,$*)/$* && $($*.post))
