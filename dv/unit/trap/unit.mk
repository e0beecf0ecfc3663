TRAP_DIR := dv/unit/trap
TRAP_BUILD := $(BUILD)/trap
TRAP_SOURCES := rtl/orw_pkg.sv rtl/orw_trap.sv rtl/chk/orw_trap_chk.sv $(TRAP_DIR)/tb_trap.sv

.PHONY: test-trap
test-trap: $(TRAP_BUILD)/Vtb_trap
	$(TRAP_BUILD)/Vtb_trap +verilator+coverage+file+$(call cov_file,test-trap)

$(TRAP_BUILD)/Vtb_trap: $(TRAP_SOURCES) $(TRAP_DIR)/unit.mk
	mkdir -p $(@D)
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 --build-jobs 2 -CFLAGS -O0 --top-module tb_trap -Mdir $(TRAP_BUILD) $(TRAP_SOURCES)

TESTS += test-trap
