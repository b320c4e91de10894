# =============================================================================
# unit.mk
# Mutant runs against the unit tests
# =============================================================================

MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 120

.PHONY: mutants

# The rows of the units listed in dv/mutants/enabled.txt
mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
