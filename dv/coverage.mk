COV_BUILD := $(BUILD)/coverage
COV_RUNS := $(COV_BUILD)/runs
# a test run alone, outside make test, still has a folder for its counts
$(shell mkdir -p $(COV_RUNS))
COV_MIN := 90

# every test run writes its own coverage file here, named after its target and seed
cov_file = $(COV_RUNS)/$(1).dat

.PHONY: coverage

# merges the files of the last make test, and runs nothing
coverage:
	$(DV_PYTHON) dv/scripts/coverage_report.py $(COV_RUNS) $(COV_BUILD)/report $(COV_MIN)
