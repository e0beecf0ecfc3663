MUTANT_BUILD := $(BUILD)/mutants

.PHONY: mutants

mutants:
	python3 dv/mutants/draw.py run $(MUTANT_BUILD)
