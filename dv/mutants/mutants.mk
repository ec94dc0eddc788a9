# ============================================================================
# mutants.mk : mutant runs of the units in CI
# ============================================================================

MUTANT_JOBS    ?= 2
MUTANT_TIMEOUT ?= 900

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --units-file dv/mutants/ci_units.txt \
	  --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
