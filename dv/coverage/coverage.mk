# COVERAGE
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_VL_OPTS := --coverage-line --coverage-user $(ROOT)/dv/coverage/vl_fatal.cpp -CFLAGS -DVL_USER_FATAL
COV_LOGS = $(BUILD)/coverage/logs

# Tests the exclusion file leaves out, each with its reason there
COV_SKIP = $(shell awk '$$1 == "test" {print $$2}' $(COV_EXCLUSIONS))
COV_TESTS = $(filter-out $(COV_SKIP),$(TESTS))

.PHONY: coverage cov-tests

coverage:
	@mkdir -p $(BUILD)
	@bash dv/coverage/run.sh $(JOBS) $(BUILD)

# Each bench compiles on one core, and its tests start once it is built. A
# failing test is recorded and still leaves its counts. The Python post
# checks are skipped, because `make test` runs them and the entropy check
# takes longer than most runs.
cov-tests: $(addprefix cov-run-,$(COV_TESTS))

cov-build-%:
	@$(MAKE) --no-print-directory vl-$* JOBS=1 VL_COVER="$(COV_VL_OPTS)" >$(COV_LOGS)/build-$*.log 2>&1 \
	  || (echo "BROKEN $* (log: $(COV_LOGS)/build-$*.log)"; exit 1)
	@echo "BUILT $*"

cov-run-%:
	@if $(MAKE) --no-print-directory vl-run-$* VL_BUILT=1 VL_POST= VL_COVER="$(COV_VL_OPTS)" \
	  >$(COV_LOGS)/$*.log 2>&1; then echo "PASS $*"; else echo "FAIL $*"; fi | tee -a $(COV_LOGS)/results.txt

$(foreach t,$(COV_TESTS),$(eval cov-run-$(t): cov-build-$(call vl_bench,$(t))))
