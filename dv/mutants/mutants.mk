MUTANT_BUILD := $(BUILD)/mutants

# a list of test targets here limits the run to their rows, the others are reported as not run
MUTANT_TESTS ?=

.PHONY: mutants

mutants:
	MUTANT_TESTS="$(MUTANT_TESTS)" python3 dv/mutants/draw.py run $(MUTANT_BUILD)
