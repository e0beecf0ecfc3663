COLLECT_DIR := dv/unit/collect
COLLECT_BUILD := $(BUILD)/collect
COLLECT_SOURCES := rtl/orw_pkg.sv rtl/orw_rfcwb_pkg.sv rtl/orw_collect_pkg.sv rtl/ram/orw_ram_sp.sv \
  rtl/models/fakeram7_256x32.sv rtl/orw_rf.sv rtl/orw_collect_unit.sv \
  rtl/orw_collect_bank_arb.sv rtl/orw_collect_dispatch.sv rtl/orw_collect_issue.sv \
  rtl/orw_collect_lsu_order.sv rtl/orw_collect_release.sv rtl/orw_collect.sv \
  rtl/chk/orw_ram_sp_chk.sv rtl/chk/orw_rf_chk.sv rtl/chk/orw_collect_chk.sv \
  rtl/chk/orw_collect_issue_chk.sv rtl/chk/orw_collect_release_chk.sv \
  $(COLLECT_DIR)/tb_collect.sv
COLLECT_SEEDS := 1 2 3

.PHONY: test-collect
test-collect: $(COLLECT_BUILD)/full/Vtb_collect $(COLLECT_BUILD)/half/Vtb_collect
	@for variant in full half; do \
	  for seed in $(COLLECT_SEEDS); do \
	    $(COLLECT_BUILD)/$$variant/Vtb_collect +seed=$$seed +verilator+seed+$$seed \
	      +verilator+coverage+file+$(call cov_file,test-collect.$$variant.$$seed) || exit 1; \
	  done; \
	done

$(COLLECT_BUILD)/%/Vtb_collect: $(COLLECT_SOURCES) $(COLLECT_DIR)/unit.mk
	mkdir -p $(@D)
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 --build-jobs 2 -CFLAGS -O0 --top-module tb_collect -Mdir $(COLLECT_BUILD)/$* \
	  -GHalfRate=$(if $(filter half,$*),1,0) $(COLLECT_SOURCES)

TESTS += test-collect
