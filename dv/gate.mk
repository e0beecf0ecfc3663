GL_VARIANT ?= 0
GL_NETLIST ?= $(BUILD)/synth/halfrate$(GL_VARIANT)/orw_top.v
GL_BUILD := $(BUILD)/gl/halfrate$(GL_VARIANT)
GL_SIM_TOP := $(GL_BUILD)/Vorw_top
GL_SEED := 5

# typical-corner cell models of the RVT cells that synthesis maps to, and the macro models
GL_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GL_CELL_MODELS = $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GL_CELL_DIR)/empty.v
GL_MODELS = $(GL_CELL_MODELS) $(MACRO_MODELS)

GL_VFLAGS := --cc --exe --build -j $(DV_JOBS) --build-jobs $(DV_JOBS) -Wno-fatal --x-assign unique --x-initial unique \
  --top-module orw_top

.PHONY: gl-reset-x gl-top-trap_illegal gl-models

gl-models:
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@test $(words $(GL_CELL_MODELS)) -eq 6 || { echo "gl: cell models missing in $(GL_CELL_DIR)"; exit 1; }

$(GL_NETLIST):
	@echo "gl: no netlist at $@; run make synth-$(GL_VARIANT) or set GL_NETLIST"; exit 1

# unknown flops and macro outputs through reset, then every control output must be known
gl-reset-x: gl-models $(GL_NETLIST)
	@mkdir -p $(GL_BUILD)
	$(GL_SIM) rtl/orw_pkg.sv dv/gate/orw_gate_reset_tb.sv $(GL_NETLIST) $(GL_MODELS) --top orw_gate_reset_tb \
	  > $(GL_BUILD)/reset_x.log 2>&1; status=$$?; grep -E "ERROR|FATAL|PASS" $(GL_BUILD)/reset_x.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS" $(GL_BUILD)/reset_x.log; then \
	    echo "gl-reset-x: FAIL, see $(GL_BUILD)/reset_x.log"; exit 1; fi

# the top-level harness built against the netlist, with every register of the netlist starting at a random value
$(GL_SIM_TOP): $(GL_NETLIST) $(DV_HARNESS_SRC) $(wildcard dv/harness/*.h) include/orw_regs.h $(DV_MODEL_LIB) \
  $(wildcard dv/model/*.h) | gl-models
	@mkdir -p $(GL_BUILD)
	$(GL_VERILATE) $(GL_VFLAGS) --Mdir $(GL_BUILD) \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness -I$(CURDIR)/include -DORW_HALF_RATE=$(GL_VARIANT)" \
	  $(abspath $(GL_NETLIST)) $(GL_MODELS) $(addprefix $(CURDIR)/,$(DV_HARNESS_SRC) $(DV_MODEL_LIB))

gl-top-trap_illegal: $(GL_SIM_TOP) $(DV_BUILD)/trap_illegal.img
	$(GL_SIM_TOP) --image $(DV_BUILD)/trap_illegal.img --seed $(GL_SEED) +verilator+rand+reset+2 +verilator+seed+$(GL_SEED)
