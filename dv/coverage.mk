COV_BUILD := $(BUILD)/cov
COV_RUNS := $(COV_BUILD)/runs
COV_VERILATOR := $(VERILATOR) --coverage-line --coverage-user
COV_MIN := 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_REPORT := python3 dv/scripts/coverage_report.py

# An assertion would otherwise abort the run before its coverage is written. The error count is
# raised so that the run goes on, and the report fails any run whose log holds an error.
COV_ERROR_LIMIT := +verilator+error+limit+100000

cov_path = $(patsubst $(BUILD)/%,$(COV_BUILD)/%,$(1))

# unit runs
COV_UNIT_SIMS :=
COV_UNIT_RUNS :=

define cov_unit
COV_UNIT_SIMS += $(2)
COV_UNIT_RUNS += cov-run-$(1)
.PHONY: cov-run-$(1)
cov-run-$(1):
	@echo "coverage: $(1)"
	@$(2) $(3) +verilator+coverage+file+$(COV_RUNS)/$(1).dat $(COV_ERROR_LIMIT) >$(COV_RUNS)/$(1).log 2>&1; \
	  echo $$$$? >$(COV_RUNS)/$(1).rc
endef

$(foreach variant,full half,$(foreach seed,$(COLLECT_SEEDS),$(eval $(call cov_unit,test-collect.$(variant).$(seed),\
  $(call cov_path,$(COLLECT_BUILD))/$(variant)/Vtb_collect,+seed=$(seed)))))
$(foreach seed,$(FETCH_SEEDS),$(eval $(call cov_unit,test-fetch.$(seed),\
  $(call cov_path,$(FETCH_BUILD))/tb_front,+seed=$(seed))))
$(foreach variant,full half,$(foreach seed,$(PORT_ARB_SEEDS),$(eval $(call cov_unit,test-port_arb.$(variant).$(seed),\
  $(call cov_path,$(PORT_ARB_BUILD))/$(variant)/Vtb_port_arb,+seed=$(seed)))))
$(foreach variant,$(RFC_VARIANTS),$(foreach seed,$(RFC_SEEDS),$(eval $(call cov_unit,test-rfc.halfrate$(variant).$(seed),\
  $(call cov_path,$(RFC_BUILD))/halfrate$(variant)/tb_rfc,+seed=$(seed)))))
$(eval $(call cov_unit,test-sched,$(call cov_path,$(SCHED_BUILD))/orw_sched_tb,))
$(foreach seed,$(SIMT_SEEDS),$(eval $(call cov_unit,test-simt.$(seed),\
  $(call cov_path,$(SIMT_BUILD))/Vtb_simt,+seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+2)))

# top-level runs
COV_TOP_TESTS := $(filter dv-top-%,$(TESTS))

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
	  $(sort $(COV_UNIT_SIMS)) >$(COV_RUNS)/build-units.log 2>&1 || \
	  echo "coverage: a unit testbench did not build, see $(COV_RUNS)/build-units.log"

$(COV_UNIT_RUNS): cov-build-units

cov-units: $(COV_UNIT_RUNS)

cov-top: cov-units
	@for target in $(COV_TOP_TESTS); do \
	  echo "coverage: $$target"; \
	  $(MAKE) --no-print-directory BUILD=$(COV_BUILD) VERILATOR="$(COV_VERILATOR)" COVERAGE=1 \
	    'DV_COV=$(COV_TOP_ARGS)' $$target >$(COV_RUNS)/$$target.log 2>&1; \
	  echo $$? >$(COV_RUNS)/$$target.rc; \
	done
