TOP := orw_top
VARIANTS := 0 1
BUILD := build

RTL_F := rtl/orw.f
SIM_F := rtl/orw_sim.f
CHK_F := rtl/orw_chk.f
LINT_WAIVERS := rtl/lint_waivers.vlt
KNOWN_ISSUES := doc/known_issues.rst

# true when the first column of a known-issues row is exactly the name in double back quotes
known_issue = grep -Eq "^ *\* - \`\`$(1)\`\` *$$" $(KNOWN_ISSUES)

MACROS := fakeram7_256x32 fakeram_256x128
MACRO_MODELS := $(foreach macro,$(MACROS),rtl/models/$(macro).sv)

VERILATOR ?= verilator
SLANG ?= slang

# synthesis at the slow corner
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(SYN_CELL_LIBS) $(addsuffix .lib,$(MACROS)))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC := syn/orw_top.sdc

# layout, one unit at a time from syn/config.mk
PNR_UNITS := orw_trap orw_warpctl orw_simt orw_decode orw_fetch orw_port_arb orw_sched orw_scoreboard \
  orw_rf orw_rfc orw_wb orw_collect
PNR_HALF_RATE_UNITS := orw_trap orw_port_arb orw_sched orw_wb orw_collect
PNR_UNIT ?= orw_trap

# The SIMT unit is 262,000 cells at 24 warps, nearly all of it thread PCs and barrier masks in
# flops, so it is laid out at 8 warps with every lane and barrier.
PNR_PARAMS_orw_simt := Warps=8

# The RFC is 402,776 cells with its 32 lanes, so it is laid out with 4 lanes of data and every
# slot and way.
PNR_PARAMS_orw_rfc := Lanes=4

PNR_HALF_RATE ?= 0
PNR_SDC := syn/orw_unit.sdc
PNR_CONFIG := syn/config.mk
PNR_REPORT := python3 syn/pnr_report.py

TESTS :=

include tools/tools.mk
include dv/dv.mk
include dv/gate.mk
include model/model.mk
include formal/formal.mk
include dv/coverage.mk
include dv/mutants/mutants.mk
include $(wildcard dv/unit/*/unit.mk)

.PHONY: lint elab test synth pnr clean
.PHONY: $(addprefix lint-verilator-,$(VARIANTS)) $(addprefix lint-slang-,$(VARIANTS))
.PHONY: $(addprefix elab-,$(VARIANTS)) $(addprefix synth-,$(VARIANTS))

lint: $(addprefix lint-verilator-,$(VARIANTS)) $(addprefix lint-slang-,$(VARIANTS))

$(addprefix lint-verilator-,$(VARIANTS)): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(SIM_F) -f $(CHK_F) --top-module $(TOP) -GHalfRate=$*

$(addprefix lint-slang-,$(VARIANTS)): lint-slang-%:
	$(SLANG) -Werror -f $(SIM_F) -f $(CHK_F) --top $(TOP) -G HalfRate=$*

elab: $(addprefix elab-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	$(SYNTH_LINT) --top $(TOP) -G HalfRate=$* -f $(RTL_F)

# Tests run in parallel, each at most once, and a test passed when its mark is made. A failed test
# whose name is the first column of a known-issues row is counted and reported but does not fail
# the run.
TEST_PASSED := $(BUILD)/passed

test:
	@if [ -z "$(strip $(TESTS))" ]; then echo "test: no test target is registered"; exit 1; fi
	@rm -rf $(TEST_PASSED) $(COV_RUNS); mkdir -p $(TEST_PASSED) $(COV_RUNS)
	-@$(MAKE) --no-print-directory -k -j $(DV_JOBS) --output-sync=target $(addprefix $(TEST_PASSED)/,$(TESTS))
	@pass=0; fail=0; unknown=0; \
	for name in $(TESTS); do \
	  if [ -f $(TEST_PASSED)/$$name ]; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	    if $(call known_issue,$$name); then \
	      echo "known failure: $$name"; \
	    else \
	      echo "failure: $$name"; unknown=$$((unknown + 1)); \
	    fi; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$unknown -eq 0 ]

$(TEST_PASSED)/%: %
	@touch $@

synth: $(addprefix synth-,$(VARIANTS))

# The full design takes more memory in one run than a shared machine has, so each partition is
# synthesized alone with the unit constraints, the top around black boxes, and the joined netlist
# is then timed as a whole with the top constraints. A partition takes about 7 GB.
SYN_PARTITION := orw_partition
SYN_PARTITION_IDS := 0 1
SYN_INPUTS = $(shell cat $(RTL_F)) $(MACRO_MODELS) tools/synth.tcl

define syn_partition_rule
$(BUILD)/synth/halfrate$(1)/partition$(2)/$(SYN_PARTITION).v: $$(SYN_INPUTS) $$(PNR_SDC)
	@test -n "$$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $$(@D)
	mkdir -p $$(@D)
	$$(SYNTH) $$(@D) $(SYN_PARTITION) "HalfRate=$(1) PartitionId=$(2)" $$(RTL_F) $$(PNR_SDC) \
	  "$$(SYN_DONT_USE)" "" $$(SYN_LIBS)
endef
$(foreach variant,$(VARIANTS),$(foreach id,$(SYN_PARTITION_IDS),\
  $(eval $(call syn_partition_rule,$(variant),$(id)))))

$(BUILD)/synth/halfrate%/top/$(TOP).v: $(SYN_INPUTS) $(SYN_SDC)
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(@D)
	mkdir -p $(@D)
	$(SYNTH) $(@D) $(TOP) HalfRate=$* $(RTL_F) $(SYN_SDC) "$(SYN_DONT_USE)" "$(SYN_PARTITION)" \
	  $(SYN_LIBS)

$(addprefix synth-,$(VARIANTS)): synth-%: $(BUILD)/synth/halfrate%/top/$(TOP).v \
  $(foreach id,$(SYN_PARTITION_IDS),$(BUILD)/synth/halfrate%/partition$(id)/$(SYN_PARTITION).v)
	rm -rf $(BUILD)/synth/halfrate$*/full
	mkdir -p $(BUILD)/synth/halfrate$*/full
	$(SYNTH_TIME) $(BUILD)/synth/halfrate$*/full $(TOP) $(SYN_SDC) $(BUILD)/synth/halfrate$*/top/$(TOP).v \
	  "$(foreach id,$(SYN_PARTITION_IDS),g_partition[$(id)].u_partition \
	  $(BUILD)/synth/halfrate$*/partition$(id)/$(SYN_PARTITION).v)" $(SYN_LIBS)
	@awk '$$1 == "wns" { found = 1; if ($$2 < 0) { print "synth-$*: worst slack " $$2 " ps"; missed = 1 } } \
	  END { if (!found) print "synth-$*: no worst slack in the report"; exit !found || missed }' \
	  $(BUILD)/synth/halfrate$*/full/results.rpt

# one unit at the slow corner, timed with the port budgets of the unit constraints
SYNTH_UNITS := orw_sched orw_scoreboard orw_collect orw_rfc orw_wb orw_rf orw_simt
SYNTH_HALF_RATE_UNITS := orw_sched orw_collect orw_wb
SYNTH_HALF_RATE ?= 0

.PHONY: $(addprefix synth-,$(SYNTH_UNITS))
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(BUILD)/synth/$*_halfrate$(SYNTH_HALF_RATE)
	$(SYNTH) $(BUILD)/synth/$*_halfrate$(SYNTH_HALF_RATE) $* \
	  "$(if $(filter $*,$(SYNTH_HALF_RATE_UNITS)),HalfRate=$(SYNTH_HALF_RATE))" \
	  $(RTL_F) $(PNR_SDC) "$(SYN_DONT_USE)" "" $(SYN_LIBS)

pnr: pnr-$(PNR_UNIT)

# synthesis of the unit, the stock flow on its netlist, then the figures of the flow's reports
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)
	mkdir -p $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/synth
	date +%s > $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/started
	$(SYNTH) $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/synth $* \
	  "$(strip $(if $(filter $*,$(PNR_HALF_RATE_UNITS)),HalfRate=$(PNR_HALF_RATE)) $(PNR_PARAMS_$*))" \
	  $(RTL_F) $(PNR_SDC) \
	  "$(SYN_DONT_USE)" "" $(SYN_LIBS)
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) ORW_UNIT=$* HALF_RATE=$(PNR_HALF_RATE) \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)) NUM_CORES=2 \
	  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/synth/$*.v)
	$(PNR_REPORT) $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/reports/asap7/$*_halfrate$(PNR_HALF_RATE)/base \
	  $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/logs/asap7/$*_halfrate$(PNR_HALF_RATE)/base \
	  $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE)/started

clean:
	rm -rf $(BUILD)
