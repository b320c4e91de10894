# =============================================================================
# unit.mk
# Mutant runs against the unit tests
# =============================================================================

MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 120

.PHONY: mutants mutant-proofs

# The rows of the units listed in dv/mutants/enabled.txt
mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

# The equivalence proofs of the surviving rows, not part of CI
mutant-proofs:
	@$(PYTHON) dv/mutants/run.py --prove --jobs 2 --timeout $(MUTANT_TIMEOUT)
