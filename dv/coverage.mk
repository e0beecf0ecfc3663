COV_BUILD := $(BUILD)/cov
COV_RUNS := $(COV_BUILD)/runs
COV_VERILATOR = $(VERILATOR) --coverage-line --coverage-user
COV_MIN := 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_REPORT := python3 dv/scripts/coverage_report.py

# An assertion would otherwise abort the run before its coverage is written. The error count is
# raised so that the run goes on, and the report fails any run whose log holds an error.
COV_ERROR_LIMIT := +verilator+error+limit+100000

# The unit fragments may be read after this one, so their variables are expanded in recipes only.
cov_path = $(patsubst $(BUILD)/%,$(COV_BUILD)/%,$(1))
cov_run = echo "coverage: $(1)"; $(2) $(3) +verilator+coverage+file+$(COV_RUNS)/$(1).dat $(COV_ERROR_LIMIT) \
  >$(COV_RUNS)/$(1).log 2>&1; echo $$? >$(COV_RUNS)/$(1).rc;

# unit testbenches
COV_COLLECT = $(call cov_path,$(COLLECT_BUILD))/$(1)/Vtb_collect
COV_FETCH = $(call cov_path,$(FETCH_BUILD))/tb_front
COV_PORT_ARB = $(call cov_path,$(PORT_ARB_BUILD))/$(1)/Vtb_port_arb
COV_RFC = $(call cov_path,$(RFC_BUILD))/halfrate$(1)/tb_rfc
COV_SCHED = $(call cov_path,$(SCHED_BUILD))/orw_sched_tb
COV_SIMT = $(call cov_path,$(SIMT_BUILD))/Vtb_simt

COV_UNIT_SIMS = $(call COV_COLLECT,full) $(call COV_COLLECT,half) $(COV_FETCH) \
  $(call COV_PORT_ARB,full) $(call COV_PORT_ARB,half) $(foreach variant,$(RFC_VARIANTS),$(call COV_RFC,$(variant))) \
  $(COV_SCHED) $(COV_SIMT)

COV_UNIT_RUNS = \
  $(foreach variant,full half,$(foreach seed,$(COLLECT_SEEDS),\
    $(call cov_run,test-collect.$(variant).$(seed),$(call COV_COLLECT,$(variant)),+seed=$(seed)))) \
  $(foreach seed,$(FETCH_SEEDS),$(call cov_run,test-fetch.$(seed),$(COV_FETCH),+seed=$(seed))) \
  $(foreach variant,full half,$(foreach seed,$(PORT_ARB_SEEDS),\
    $(call cov_run,test-port_arb.$(variant).$(seed),$(call COV_PORT_ARB,$(variant)),+seed=$(seed)))) \
  $(foreach variant,$(RFC_VARIANTS),$(foreach seed,$(RFC_SEEDS),\
    $(call cov_run,test-rfc.halfrate$(variant).$(seed),$(call COV_RFC,$(variant)),+seed=$(seed)))) \
  $(call cov_run,test-sched,$(COV_SCHED),) \
  $(foreach seed,$(SIMT_SEEDS),\
    $(call cov_run,test-simt.$(seed),$(COV_SIMT),+seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+2))

# top-level tests
# The target measurement repeats the runs of dv-top-mix and dv-top-mix-rfc-off and names no
# coverage file, so it is left out.
COV_TOP_SKIP := dv-top-targets
COV_TOP_TESTS = $(filter-out $(COV_TOP_SKIP),$(filter dv-top-%,$(TESTS)))

# The harness writes its coverage file even when the test fails. A test that loops over seeds
# gets one file per seed through the shell variable of its loop.
COV_TOP_ARGS := --coverage $(COV_RUNS)/$$@$$$${seed:+_$$$$seed}.dat $(COV_ERROR_LIMIT)

.PHONY: coverage cov-clean cov-build-units cov-units cov-top

coverage: cov-top
	$(COV_REPORT) --runs $(COV_RUNS) --out $(COV_BUILD) --waivers $(COV_WAIVERS) \
	  --known-issues $(KNOWN_ISSUES) --min $(COV_MIN)

cov-clean:
	rm -rf $(COV_RUNS)
	mkdir -p $(COV_RUNS)

# A testbench that does not build leaves its runs without a simulator, and they fail.
cov-build-units: cov-clean
	@echo "coverage: building unit testbenches"
	@$(MAKE) --no-print-directory -k BUILD=$(COV_BUILD) VERILATOR="$(COV_VERILATOR)" \
	  $(COV_UNIT_SIMS) >$(COV_RUNS)/build-units.log 2>&1 || \
	  echo "coverage: a unit testbench did not build, see $(COV_RUNS)/build-units.log"

cov-units: cov-build-units
	@$(COV_UNIT_RUNS)

cov-top: cov-units
	@for target in $(COV_TOP_TESTS); do \
	  echo "coverage: $$target"; \
	  $(MAKE) --no-print-directory BUILD=$(COV_BUILD) VERILATOR="$(COV_VERILATOR)" COVERAGE=1 \
	    'DV_COV=$(COV_TOP_ARGS)' $$target >$(COV_RUNS)/$$target.log 2>&1; \
	  echo $$? >$(COV_RUNS)/$$target.rc; \
	done
