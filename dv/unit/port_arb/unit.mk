PORT_ARB_DIR := dv/unit/port_arb
PORT_ARB_BUILD := $(BUILD)/port_arb
PORT_ARB_SOURCES := rtl/orw_pkg.sv rtl/orw_port_arb_port.sv rtl/orw_port_arb.sv \
  rtl/chk/orw_port_arb_chk.sv $(PORT_ARB_DIR)/tb_port_arb.sv
PORT_ARB_SEEDS := 1 2 3

.PHONY: test-port_arb
test-port_arb: $(PORT_ARB_BUILD)/full/Vtb_port_arb $(PORT_ARB_BUILD)/half/Vtb_port_arb
	@for variant in full half; do \
	  for seed in $(PORT_ARB_SEEDS); do \
	    $(PORT_ARB_BUILD)/$$variant/Vtb_port_arb +seed=$$seed +verilator+seed+$$seed \
	      +verilator+coverage+file+$(call cov_file,test-port_arb.$$variant.$$seed) || exit 1; \
	  done; \
	done

$(PORT_ARB_BUILD)/%/Vtb_port_arb: $(PORT_ARB_SOURCES) $(PORT_ARB_DIR)/unit.mk
	mkdir -p $(@D)
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 --build-jobs 2 -CFLAGS -O0 --top-module tb_port_arb -Mdir $(PORT_ARB_BUILD)/$* \
	  -GHalfRate=$(if $(filter half,$*),1,0) $(PORT_ARB_SOURCES)

TESTS += test-port_arb
