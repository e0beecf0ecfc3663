# simulator: Verilator front end for C++ harnesses, and the event simulator
SIM_VERILATE ?= poppy verilate
SIM ?= poppy sim

# short simulator runs of the proofs' property modules in the unit testbenches
FORMAL_SIM ?= $(SIM) --seed 1

# synthesis lint for elab: latches, loops, undriven and multiply driven nets
SYNTH_LINT ?= gatesyn lint --rules chip --no-latches --clock clk --reset rst_n \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach macro,$(MACROS),--blackbox $(macro))

# synthesis with a timing report, and the reference for equivalence
SYNTH ?= gatesyn tools/synth.tcl
SYNTH_REF ?= gatesyn ref

# router under the stock OpenROAD flow, and equivalence
PNR_EXE ?= laypnr
PNR_FLOW ?= $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR_EXE))
EQUIV ?= eqcheck
