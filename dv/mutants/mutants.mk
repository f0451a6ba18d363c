# Mutant run

MUTANTS_OUT ?= $(OUT)/mutants

.PHONY: mutants

# Run every row of the mutant table against its own test
mutants:
	@MUTANT_OUT=$(MUTANTS_OUT) MUTANT_RUNNER=$(TEST_RUNNER) dv/mutants/run_mutants.sh
