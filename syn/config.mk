ORW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
HALF_RATE ?= 0
ORW_UNIT ?= orw_top

export PLATFORM = asap7
export DESIGN_NAME = $(ORW_UNIT)
export DESIGN_NICKNAME = $(ORW_UNIT)_halfrate$(HALF_RATE)

# sources, and the parameters of the units that have HalfRate
ORW_HALF_RATE_UNITS = orw_top orw_trap orw_port_arb orw_sched orw_wb orw_collect
export VERILOG_FILES = $(addprefix $(ORW_ROOT)/,$(shell grep -v '^//' $(ORW_ROOT)/rtl/orw.f))
export VERILOG_TOP_PARAMS = $(if $(filter $(ORW_UNIT),$(ORW_HALF_RATE_UNITS)),HalfRate $(HALF_RATE))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(ORW_ROOT)/syn/$(if $(filter orw_top,$(ORW_UNIT)),orw_top,orw_unit).sdc

# register-file and I-cache macros
ORW_MACROS = fakeram7_256x32 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach macro,$(ORW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ORW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement, with pins on every track of two layers each way because a unit has
# thousands of ports on a small die
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# A unit with more ports than a die at 40% utilization has pin positions for gets a square die
# sized by its pins (side in um). Such a die takes no fill cells, which would outnumber the logic
# many times over. The arbiter has 34,974 ports for about 13,000 cells, the scheduler 14,562.
# At 220 um two pins of write-back's eviction data touched the metal of other nets at full rate.
ORW_DIE_orw_port_arb = 320
ORW_DIE_orw_sched = 240
ORW_DIE_orw_wb = 230
ORW_DIE = $(ORW_DIE_$(ORW_UNIT))
ifneq ($(ORW_DIE),)
export DIE_AREA = 0 0 $(ORW_DIE) $(ORW_DIE)
export CORE_AREA = 2 2 $(shell expr $(ORW_DIE) - 2) $(shell expr $(ORW_DIE) - 2)
export FILL_CELLS =
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55

# units whose hold repair needs more buffers than the flow's limit
ORW_HOLD_UNITS = orw_rf
ifneq ($(filter $(ORW_UNIT),$(ORW_HOLD_UNITS)),)
export POST_CTS_TCL = $(ORW_ROOT)/syn/hold_repair.tcl
# Detailed routing took about 20 ps of hold from the bank write inputs of the register file that
# the repair at global route had left with 20 ps, so the repairs keep 40 ps.
export HOLD_SLACK_MARGIN = 40
endif
export SYNTH_HIERARCHICAL = 1

# setup uncertainty of the built clock tree
export PRE_CTS_TCL = $(ORW_ROOT)/syn/propagated_clock.tcl

# routed nets and the worst slack of each corner, written after the final report
export POST_FINAL_REPORT_TCL = $(ORW_ROOT)/syn/signoff_report.tcl
