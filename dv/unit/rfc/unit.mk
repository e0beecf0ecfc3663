RFC_TB_DIR := dv/unit/rfc
RFC_BUILD := $(BUILD)/rfc
RFC_SEEDS := 1 2 3
RFC_VARIANTS := 0 1
RFC_SOURCES := rtl/orw_pkg.sv rtl/orw_rfcwb_pkg.sv rtl/orw_skid.sv rtl/orw_rfc.sv rtl/orw_wb.sv \
  rtl/orw_wb_decide.sv rtl/orw_wb_half.sv rtl/orw_wb_queue.sv rtl/orw_wb_stage2.sv \
  rtl/chk/orw_rfc_chk.sv rtl/chk/orw_wb_chk.sv rtl/chk/orw_wb_decide_chk.sv rtl/chk/orw_skid_chk.sv $(RFC_TB_DIR)/tb_rfc.sv

.PHONY: test-rfc

$(RFC_BUILD)/halfrate%/tb_rfc: $(RFC_SOURCES) $(RFC_TB_DIR)/unit.mk
	mkdir -p $(RFC_BUILD)/halfrate$*
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -j 2 --build-jobs 2 -CFLAGS -O1 -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --unroll-count 8 --top-module tb_rfc -GHalfRate=$* -Mdir $(RFC_BUILD)/halfrate$* -o tb_rfc $(RFC_SOURCES)

test-rfc: $(foreach variant,$(RFC_VARIANTS),$(RFC_BUILD)/halfrate$(variant)/tb_rfc)
	@for variant in $(RFC_VARIANTS); do \
	  for seed in $(RFC_SEEDS); do \
	    echo "test-rfc: half rate $$variant, seed $$seed"; \
	    $(RFC_BUILD)/halfrate$$variant/tb_rfc +seed=$$seed \
	      +verilator+coverage+file+$(call cov_file,test-rfc.$$variant.$$seed) || exit 1; \
	  done; \
	done

TESTS += test-rfc
