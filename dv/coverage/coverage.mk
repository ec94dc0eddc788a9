# ============================================================================
# coverage.mk : line and branch coverage of the RTL over the test suite
# ============================================================================

COV_BUILD    := $(BUILD)/cov/suite
COV_DATA     := $(COV_BUILD)/data
COV_JOBS     ?= 3
COV_GOAL     ?= 90
COV_TOOL     ?= verilator_coverage
COV_REPORT   := dv/coverage/coverage_report.py
COV_EXCLUDE  := dv/coverage/exclusions.txt
COV_PLAN     := doc/testplan.rst

# Tests that run no simulator and so write no coverage data
COV_NOSIM    := top_model_selftest top_stats_selftest top_latency
COV_TESTS    := $(filter-out $(COV_NOSIM),$(TESTS))

# Simulators are built and run by the rules of the test suite with these two
# variables replaced. Each Verilator build gets one job so that COV_JOBS
# bounds the processes.
COV_VL_SIM   := $(VL_SIM) --coverage-line --coverage-user --build-jobs 1 --verilate-jobs 1

# Each test names its data file after itself. The rules expand VL_RUN either
# in the recipe, where $@ is the test target, or in $(call) before $(eval),
# where $@ is still empty. The second case emits a reference to $@ that the
# recipe expands later.
COV_FILE     := $$(if $$@,$$(@:test-%=%),$$$$(@:test-%=%)).dat
COV_VL_RUN   := $(VL_RUN) +verilator+coverage+file+$(COV_DATA)/$(COV_FILE)

.PHONY: coverage coverage-run coverage-report

coverage: coverage-run
	$(cov-report)

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
coverage-run:
	@rm -rf $(COV_DATA) $(COV_BUILD)/results && mkdir -p $(COV_DATA)
	@$(MAKE) --no-print-directory -k -j $(COV_JOBS) BUILD=$(COV_BUILD) \
	    VL_SIM='$(COV_VL_SIM)' VL_RUN='$(COV_VL_RUN)' \
	    $(addprefix test-,$(COV_TESTS)) || true
	@$(PYTHON) dv/scripts/summarize.py $(COV_BUILD)/results dv/known_issues.txt \
	    $(COV_TESTS) > $(COV_BUILD)/summary.txt || true

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# Only the data of tests that passed is merged. A failed test is listed in
# the report and its coverage is not counted. A passed test without data is
# reported by the script.
define cov-report
@files=""; \
for test in $$(sed -n 's/^PASSED  *\([^ ]*\).*/\1/p' $(COV_BUILD)/summary.txt); do \
    test -f $(COV_DATA)/$$test.dat && files="$$files $(COV_DATA)/$$test.dat"; \
done; \
test -n "$$files" || { echo "FAIL no test passed"; exit 1; }; \
$(COV_TOOL) --write $(COV_BUILD)/merged.dat $$files
@$(PYTHON) $(COV_REPORT) --merged $(COV_BUILD)/merged.dat --data $(COV_DATA) \
    --summary $(COV_BUILD)/summary.txt --exclusions $(COV_EXCLUDE) --plan $(COV_PLAN) \
    --uncovered $(COV_BUILD)/uncovered.txt --goal $(COV_GOAL) $(COV_TESTS)
endef

coverage-report:
	$(cov-report)
