# COVERAGE
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_LOGS = $(BUILD)/coverage/logs

# Tests the exclusion file leaves out, each with its reason there
COV_SKIP = $(shell awk '$$1 == "test" {print $$2}' $(COV_EXCLUSIONS))
COV_TESTS = $(filter-out $(COV_SKIP),$(TESTS))

# Tests of the top-level benches come first, so that their long builds start first
COV_TOP_TESTS = $(foreach t,$(COV_TESTS),$(if $(filter rtl/cm_top_sim.f,$($(t).files)),$(t)))
COV_ORDER = $(COV_TOP_TESTS) $(filter-out $(COV_TOP_TESTS),$(COV_TESTS))

.PHONY: coverage cov-tests cov-list

coverage:
	@mkdir -p $(BUILD)
	@bash dv/coverage/run.sh $(JOBS) $(BUILD)

cov-list:
	@$(foreach t,$(COV_TESTS),echo "$(t) $(call vl_bench,$(t))";)

# A failing test is recorded here and judged by run.sh, so that every test
# still runs and adds its counts. The Python post checks are left to
# `make test`, because the entropy check takes longer than most runs.
cov-tests: $(addprefix cov-run-,$(COV_ORDER))

cov-run-%:
	@start=$$(date +%s); if $(MAKE) --no-print-directory vl-run-$* VL_POST= >$(COV_LOGS)/$*.log 2>&1; \
	  then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict $* $$(($$(date +%s) - start)) s" | tee -a $(COV_LOGS)/results.txt

$(foreach t,$(COV_TESTS),$(eval cov-run-$(t): $(BUILD)/vl-$(call vl_bench,$(t))/Vbench))
