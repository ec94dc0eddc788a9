# ============================================================================
# coverage.mk : line and branch coverage of the RTL over the test suite
# ============================================================================

COV_GOAL     ?= 90
COV_TOOL     ?= verilator_coverage
COV_REPORT   := dv/coverage/coverage_report.py
COV_EXCLUDE  := dv/coverage/exclusions.txt
COV_PLAN     := doc/testplan.rst
COV_SUMMARY  := $(BUILD)/summary.txt
COV_MERGED   := $(BUILD)/cov/merged.dat

# Tests that run no simulator and so write no coverage data
COV_NOSIM    := top_model_selftest top_stats_selftest top_latency ecg_model_selftest
COV_TESTS    := $(filter-out $(COV_NOSIM),$(TESTS))

.PHONY: coverage

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# The simulators of make test are built with coverage (COVERAGE=1), so the
# report reads the data of that run. make test runs first when its summary
# is missing. Only the data of tests that passed is merged. A failed test is
# listed in the report and its coverage is not counted. A passed test
# without data is reported by the script.
coverage:
	@test "$(COVERAGE)" = 1 || { echo "FAIL coverage needs COVERAGE=1"; exit 1; }
	@test -f $(COV_SUMMARY) || $(MAKE) --no-print-directory test || true
	@test -f $(COV_SUMMARY) || { echo "FAIL no test summary in $(COV_SUMMARY)"; exit 1; }
	@files=""; \
	for test in $$(sed -n 's/^PASSED  *\([^ ]*\).*/\1/p' $(COV_SUMMARY)); do \
	    test -f $(COV_DATA)/$$test.dat && files="$$files $(COV_DATA)/$$test.dat"; \
	done; \
	test -n "$$files" || { echo "FAIL no test passed"; exit 1; }; \
	$(COV_TOOL) --write $(COV_MERGED) $$files
	@$(PYTHON) $(COV_REPORT) --merged $(COV_MERGED) --data $(COV_DATA) \
	    --summary $(COV_SUMMARY) --exclusions $(COV_EXCLUDE) --plan $(COV_PLAN) \
	    --uncovered $(BUILD)/cov/uncovered.txt --goal $(COV_GOAL) $(COV_TESTS)
