# simulator: Verilator front end for C++ harnesses, and the event simulator
SIM_VERILATE ?= poppy verilate
SIM ?= poppy sim

# short simulator runs of the proofs' property modules in the unit testbenches
FORMAL_SIM ?= $(SIM) --seed 1

# gate-level runs of the synthesized top: four-state with the cells' timing paths and checks off, and the C++
# harness on the netlist
GL_SIM ?= $(SIM) -nospecify
GL_VERILATE ?= $(SIM_VERILATE)

# synthesis lint for elab: latches, loops, undriven and multiply driven nets, and reads that can pass
# the end of an array
SYNTH_LINT ?= tools/synth_lint.sh --rules chip --no-latches --clock clk --reset rst_n \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach macro,$(MACROS),--blackbox $(macro))

# synthesis with a timing report, timing of a netlist joined from parts, and the reference for
# equivalence
SYNTH ?= gatesyn tools/synth.tcl
SYNTH_TIME ?= gatesyn tools/synth_time.tcl
SYNTH_REF ?= gatesyn ref

# router under the stock OpenROAD flow, and equivalence
PNR_EXE ?= laypnr
PNR_FLOW ?= $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR_EXE))
EQUIV ?= eqcheck

# equivalence of a unit's routed netlist with its RTL, after make pnr-UNIT
PNR_EQ_BUDGET_S ?= 3600
PNR_CELL_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(SYN_CELL_LIBS))

.PHONY: $(addprefix pnr-equiv-,$(PNR_UNITS))
$(addprefix pnr-equiv-,$(PNR_UNITS)): pnr-equiv-%:
	SYNTH_REF="$(SYNTH_REF)" EQUIV="$(EQUIV)" PNR_EQ_BUDGET_S=$(PNR_EQ_BUDGET_S) tools/pnr_eqcheck.sh $* \
	  "$(strip $(if $(filter $*,$(PNR_HALF_RATE_UNITS)),HalfRate=$(PNR_HALF_RATE)) $(PNR_PARAMS_$*))" \
	  $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE) $(RTL_F) "$(MACRO_MODELS)" $(PNR_CELL_LIBS)

# Diagnostic synthesis of one partition with its units kept in place, so that the worst paths can be
# followed through the unit pins. The netlist is not joined or used by any other target.
SYNTH_KEEP_MODULES ?= orw_fetch orw_decode orw_scoreboard orw_sched orw_simt orw_collect orw_rf orw_rfc orw_wb
SYNTH_KEEP_PARTITION ?= 0
SYNTH_KEEP_DIR = $(BUILD)/synth/halfrate$*/keep$(SYNTH_KEEP_PARTITION)

.PHONY: $(addprefix synth-keep-,$(VARIANTS))
$(addprefix synth-keep-,$(VARIANTS)): synth-keep-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_KEEP_DIR)
	mkdir -p $(SYNTH_KEEP_DIR)
	SYNTH_KEEP_MODULES="$(SYNTH_KEEP_MODULES)" $(SYNTH) $(SYNTH_KEEP_DIR) $(SYN_PARTITION) \
	  "HalfRate=$* PartitionId=$(SYNTH_KEEP_PARTITION)" $(RTL_F) $(PNR_SDC) "$(SYN_DONT_USE)" "" $(SYN_LIBS)
