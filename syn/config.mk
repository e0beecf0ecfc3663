ORW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
HALF_RATE ?= 0

export PLATFORM = asap7
export DESIGN_NAME = orw_top
export DESIGN_NICKNAME = orw_top_halfrate$(HALF_RATE)

# sources
export VERILOG_FILES = $(addprefix $(ORW_ROOT)/,$(shell grep -v '^//' $(ORW_ROOT)/rtl/orw.f))
export VERILOG_TOP_PARAMS = HalfRate $(HALF_RATE)
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(ORW_ROOT)/syn/orw_top.sdc

# register-file, stack and I-cache macros
ORW_MACROS = fakeram7_256x32 fakeram_256x128 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach macro,$(ORW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ORW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export SYNTH_HIERARCHICAL = 1
