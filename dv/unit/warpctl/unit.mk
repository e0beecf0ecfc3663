WARPCTL_DIR := dv/unit/warpctl
WARPCTL_BUILD := $(BUILD)/warpctl
WARPCTL_SOURCES := rtl/orw_pkg.sv rtl/orw_warpctl.sv rtl/chk/orw_warpctl_chk.sv $(WARPCTL_DIR)/tb_warpctl.sv

.PHONY: test-warpctl
test-warpctl: $(WARPCTL_BUILD)/Vtb_warpctl
	$(WARPCTL_BUILD)/Vtb_warpctl +verilator+coverage+file+$(call cov_file,test-warpctl)

$(WARPCTL_BUILD)/Vtb_warpctl: $(WARPCTL_SOURCES) $(WARPCTL_DIR)/unit.mk
	mkdir -p $(@D)
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 --build-jobs 2 -CFLAGS -O0 --top-module tb_warpctl -Mdir $(WARPCTL_BUILD) $(WARPCTL_SOURCES)

TESTS += test-warpctl
