FETCH_TB_DIR := dv/unit/fetch
FETCH_BUILD := $(BUILD)/fetch
FETCH_SEEDS := 1 2
FETCH_SOURCES := rtl/orw_pkg.sv rtl/orw_front_pkg.sv rtl/ram/orw_ram_sp.sv \
  rtl/models/fakeram_256x128.sv rtl/orw_pick_lowest.sv rtl/orw_pick_rotate.sv \
  rtl/orw_fetch_miss.sv rtl/orw_fetch.sv rtl/orw_decode_word.sv rtl/orw_decode.sv \
  rtl/chk/orw_ram_sp_chk.sv rtl/chk/orw_fetch_chk.sv rtl/chk/orw_decode_chk.sv \
  rtl/chk/orw_binds.sv $(FETCH_TB_DIR)/tb_front.sv

.PHONY: test-fetch

$(FETCH_BUILD)/tb_front: $(FETCH_SOURCES) $(FETCH_TB_DIR)/unit.mk
	mkdir -p $(FETCH_BUILD)
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -j 2 --build-jobs 2 -CFLAGS -O0 -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --top-module tb_front -Mdir $(FETCH_BUILD) -o tb_front $(FETCH_SOURCES)

test-fetch: $(FETCH_BUILD)/tb_front
	@for seed in $(FETCH_SEEDS); do \
	  echo "test-fetch: seed $$seed"; \
	  $(FETCH_BUILD)/tb_front +seed=$$seed +verilator+coverage+file+$(call cov_file,test-fetch.$$seed) || exit 1; \
	done

TESTS += test-fetch
