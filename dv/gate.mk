GL_VARIANT ?= 0
GL_SEED := 5

# The joined netlist of make synth is the default. With GL_PARTITIONS=rtl the top's own netlist is read with
# the partitions, which it leaves as black boxes, taken from the RTL, because the whole netlist needs more
# memory in the simulator's build than a shared machine has.
GL_PARTITIONS ?= netlist
ifeq ($(GL_PARTITIONS),rtl)
GL_NETLIST ?= $(BUILD)/synth/halfrate$(GL_VARIANT)/top/orw_top.v
GL_RTL := $(filter-out rtl/orw_top.sv,$(shell cat $(RTL_F)))
else
GL_NETLIST ?= $(BUILD)/synth/halfrate$(GL_VARIANT)/full/orw_top.v
GL_RTL :=
endif

GL_BUILD := $(BUILD)/gl/halfrate$(GL_VARIANT)_$(GL_PARTITIONS)
GL_SIM_TOP := $(GL_BUILD)/Vorw_top
GL_PACKAGES := rtl/orw_pkg.sv $(filter-out rtl/orw_pkg.sv,$(filter %_pkg.sv,$(GL_RTL)))
GL_SOURCES = $(GL_PACKAGES) $(filter-out %_pkg.sv,$(GL_RTL)) $(GL_NETLIST)

# typical-corner models of the RVT cells that synthesis maps to, and the macro models
GL_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GL_CELL_MODELS = $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GL_CELL_DIR)/empty.v
GL_MODELS = $(GL_CELL_MODELS) $(MACRO_MODELS)

GL_VFLAGS := --cc --exe --build -j $(DV_JOBS) --build-jobs $(DV_JOBS) -Wno-fatal --x-assign unique --x-initial unique \
  --top-module orw_top

.PHONY: gl-reset-x gl-top-trap_illegal gl-models

gl-models:
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@test $(words $(GL_CELL_MODELS)) -eq 6 || { echo "gl: five RVT cell models expected in $(GL_CELL_DIR)"; exit 1; }
	@for model in $(GL_MODELS); do test -f $$model || { echo "gl: no model $$model"; exit 1; }; done

$(GL_NETLIST):
	@echo "gl: no netlist at $@; run make synth-$(GL_VARIANT) or set GL_NETLIST"; exit 1

# unknown registers and macro outputs through reset, then every control output must be known
gl-reset-x: gl-models $(GL_NETLIST)
	@mkdir -p $(GL_BUILD)
	$(GL_SIM) $(GL_SOURCES) dv/gate/orw_gate_reset_tb.sv $(GL_MODELS) --top orw_gate_reset_tb \
	  > $(GL_BUILD)/reset_x.log 2>&1; status=$$?; grep -E "ERROR|FATAL|PASS" $(GL_BUILD)/reset_x.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS" $(GL_BUILD)/reset_x.log; then \
	    echo "gl-reset-x: FAIL, see $(GL_BUILD)/reset_x.log"; exit 1; fi

# the top-level harness built against the netlist, with every register starting at a random value
$(GL_SIM_TOP): $(GL_NETLIST) $(GL_RTL) $(DV_HARNESS_SRC) $(wildcard dv/harness/*.h) include/orw_regs.h $(DV_MODEL_LIB) \
  $(wildcard dv/model/*.h) | gl-models
	@mkdir -p $(GL_BUILD)
	$(GL_VERILATE) $(GL_VFLAGS) --Mdir $(GL_BUILD) \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness -I$(CURDIR)/include -DORW_HALF_RATE=$(GL_VARIANT)" \
	  $(GL_SOURCES) $(GL_MODELS) $(addprefix $(CURDIR)/,$(DV_HARNESS_SRC) $(DV_MODEL_LIB))

gl-top-trap_illegal: $(GL_SIM_TOP) $(DV_BUILD)/trap_illegal.img
	$(GL_SIM_TOP) --image $(DV_BUILD)/trap_illegal.img --seed $(GL_SEED) +verilator+rand+reset+2 +verilator+seed+$(GL_SEED)
