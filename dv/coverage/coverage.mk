# COVERAGE
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_LOGS = $(BUILD)/coverage/logs

# Tests the exclusion file leaves out, each with its reason there
COV_SKIP = $(shell awk '$$1 == "test" {print $$2}' $(COV_EXCLUSIONS))
COV_TESTS = $(filter-out $(COV_SKIP),$(TESTS))

# The longest runs start first, then the other tests of the top-level
# benches, whose builds take longest
COV_FIRST := rec_flr_share rec_flr_share_pf ats_dr10 named_zeroize_take rec_flr_inflight_ats \
  rec_flr_inflight
COV_TOP_TESTS = $(foreach t,$(COV_TESTS),$(if $(filter rtl/cm_top_sim.f,$($(t).files)),$(t)))
COV_ORDER = $(foreach t,$(COV_FIRST),$(filter $(t),$(COV_TESTS))) \
  $(filter-out $(COV_FIRST),$(COV_TOP_TESTS)) $(filter-out $(COV_TOP_TESTS),$(COV_TESTS))
cov_unique = $(if $(1),$(firstword $(1)) $(call cov_unique,$(filter-out $(firstword $(1)),$(1))))
COV_BENCHES = $(call cov_unique,$(foreach t,$(COV_ORDER),$(call vl_bench,$(t))))

# SHORTER RUNS
# Plusargs that shorten a test in the coverage run only, set here or in the
# bench's test.mk. The test plan lists what these runs cover.
$(foreach t,$(filter ring_mixed_s%,$(TESTS)),$(eval $(t).cov_args := +RUN_CYCLES=60000))
ring_throughput.cov_args := +WINDOW=100000

.PHONY: coverage cov-builds cov-tests cov-list

coverage:
	@mkdir -p $(BUILD)
	+@bash dv/coverage/run.sh $(JOBS) $(BUILD)

cov-list:
	@$(foreach t,$(COV_TESTS),echo "$(t) $(call vl_bench,$(t))";)

# run.sh builds every bench before the first run. A make that still waits
# for a build passes over the tests that need it and starts the later ones,
# so the longest runs would otherwise start last.
cov-builds: $(foreach b,$(COV_BENCHES),$(BUILD)/vl-$(b)/Vbench)

# A failing test is recorded here and judged by run.sh, so that every test
# still runs and adds its counts. The Python post checks are left to
# `make test`, because the entropy check takes longer than most runs.
cov-tests: $(addprefix cov-run-,$(COV_ORDER))

cov-run-%:
	@start=$$(date +%s); if $(MAKE) --no-print-directory vl-run-$* VL_POST= VL_SHORT=yes >$(COV_LOGS)/$*.log 2>&1; \
	  then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict $* $$(($$(date +%s) - start)) s" | tee -a $(COV_LOGS)/results.txt

$(foreach t,$(COV_TESTS),$(eval cov-run-$(t): $(BUILD)/vl-$(call vl_bench,$(t))/Vbench))
