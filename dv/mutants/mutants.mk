# ============================================================================
# mutants.mk : mutant runs of the units in CI
# ============================================================================

MUTANT_JOBS    ?= 2
MUTANT_TIMEOUT ?= 900
# make ci passes the results of its own make test, so that a test which
# passed there is not run again as the baseline of its mutants
MUTANT_RESULTS ?=

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --units-file dv/mutants/ci_units.txt \
	  --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_RESULTS),--results $(MUTANT_RESULTS))
