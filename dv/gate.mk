GL_VARIANT ?= 0
GL_SEED := 5
GL_SYNTH := $(BUILD)/synth/halfrate$(GL_VARIANT)

# The joined netlist of make synth is the default. Its harness build needs about 16 GB, so the partitions,
# which the top's own netlist leaves as black boxes, can come from the RTL instead (GL_PARTITIONS=rtl), or
# partition 0, where the harness places warp 0, from its own netlist and partition 1 from the RTL
# (GL_PARTITIONS=first).
GL_PARTITIONS ?= netlist
ifeq ($(filter $(GL_PARTITIONS),netlist rtl first),)
$(error GL_PARTITIONS must be netlist, rtl or first)
endif
ifeq ($(GL_PARTITIONS),netlist)
GL_NETLIST ?= $(GL_SYNTH)/full/orw_top.v
GL_RTL :=
else
GL_RTL := $(filter-out rtl/orw_top.sv,$(shell cat $(RTL_F)))
endif
ifeq ($(GL_PARTITIONS),rtl)
GL_NETLIST ?= $(GL_SYNTH)/top/orw_top.v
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

# partition 0 renamed in its netlist and in the top's instance, so that partition 1 can take the RTL module
ifeq ($(GL_PARTITIONS),first)
GL_NETLIST := $(GL_BUILD)/orw_top_first.v
GL_NETLIST_PARTS := $(GL_SYNTH)/top/orw_top.v $(GL_SYNTH)/partition0/orw_partition.v

$(GL_NETLIST): $(GL_NETLIST_PARTS)
	@mkdir -p $(@D)
	sed -E 's/^( *)orw_partition #\(.*\) (\\g_partition\[0\]\.u_partition )/\1orw_partition_gates \2/' \
	  $(word 1,$^) > $@
	sed -E '0,/^module orw_partition\(/s//module orw_partition_gates(/' $(word 2,$^) >> $@
	@test $$(grep -c '^ *orw_partition_gates \\g_partition\[0\]\.u_partition ' $@) -eq 1 && \
	  test $$(grep -c '^module orw_partition_gates(' $@) -eq 1 || { echo "gl: partition 0 not renamed in $@"; exit 1; }

$(GL_NETLIST_PARTS):
	@echo "gl: no netlist at $@; run make synth-$(GL_VARIANT)"; exit 1
else
$(GL_NETLIST):
	@echo "gl: no netlist at $@; run make synth-$(GL_VARIANT) or set GL_NETLIST"; exit 1
endif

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
