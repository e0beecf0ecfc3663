MUTANT_BUILD := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 900
# a list of row ids here runs those rows only
MUTANT_ROWS ?=

# Each row builds its tests in a copy of the repository with the simulator of record, which counts
# no coverage. A test that fails there on the unmodified RTL is built with the fallback instead,
# the simulator of make test without coverage. A row that does not build or runs past
# MUTANT_TIMEOUT seconds is not killed.
MUTANT_MAKE_ARGS = DV_VERILATE="$(SIM_VERILATE)" DV_COVERAGE= DV_JOBS=1
MUTANT_FALLBACK_ARGS = DV_COVERAGE= DV_JOBS=1

.PHONY: mutants

mutants:
	MUTANT_MAKE_ARGS='$(MUTANT_MAKE_ARGS)' MUTANT_FALLBACK_ARGS='$(MUTANT_FALLBACK_ARGS)' MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  $(DV_PYTHON) dv/mutants/draw.py run $(MUTANT_BUILD) $(DV_JOBS) $(MUTANT_ROWS)
