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

.PHONY: $(addprefix pnr-eqcheck-,$(PNR_UNITS))
$(addprefix pnr-eqcheck-,$(PNR_UNITS)): pnr-eqcheck-%:
	SYNTH_REF="$(SYNTH_REF)" EQUIV="$(EQUIV)" PNR_EQ_BUDGET_S=$(PNR_EQ_BUDGET_S) tools/pnr_eqcheck.sh $* \
	  "$(strip $(if $(filter $*,$(PNR_HALF_RATE_UNITS)),HalfRate=$(PNR_HALF_RATE)) $(PNR_PARAMS_$*))" \
	  $(BUILD)/pnr/$*_halfrate$(PNR_HALF_RATE) $(RTL_F) "$(MACRO_MODELS)" $(PNR_CELL_LIBS)
