SIMT_BUILD := $(BUILD)/simt
SIMT_SEEDS ?= 1 2 3
SIMT_RTL := rtl/orw_pkg.sv rtl/orw_simt_pkg.sv rtl/orw_pick_lowest.sv rtl/orw_pick_rotate.sv \
  rtl/orw_simt_arb.sv rtl/orw_simt_pred.sv rtl/orw_simt_brx.sv rtl/orw_simt_slot.sv \
  rtl/orw_simt_exec.sv rtl/orw_simt_pcs.sv rtl/orw_simt_select.sv rtl/orw_simt_state.sv \
  rtl/orw_simt.sv rtl/chk/orw_simt_chk.sv rtl/chk/orw_simt_props.sv
SIMT_TB := dv/unit/simt/tb_simt.sv

.PHONY: test-simt test-simt-seeds

test-simt: $(SIMT_BUILD)/Vtb_simt
	@for seed in $(SIMT_SEEDS); do \
	  echo "test-simt: seed $$seed"; \
	  $(SIMT_BUILD)/Vtb_simt +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(call cov_file,test-simt.$$seed) || exit 1; \
	done

$(SIMT_BUILD)/Vtb_simt: $(SIMT_RTL) $(SIMT_TB) dv/unit/simt/unit.mk
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert --x-assign unique --x-initial unique --build-jobs 2 -CFLAGS -O0 -Irtl --top-module tb_simt \
	  -Mdir $(SIMT_BUILD) -o Vtb_simt $(SIMT_RTL) $(SIMT_TB)

# five seeds past those of test-simt, whose traffic kills or stops a warp in the output cycle of
# its BAR or times out a BAR of the directed cases
SIMT_MORE_SEEDS := 9 12 15 16 20

test-simt-seeds: $(SIMT_BUILD)/Vtb_simt
	@for seed in $(SIMT_MORE_SEEDS); do \
	  echo "test-simt-seeds: seed $$seed"; \
	  $(SIMT_BUILD)/Vtb_simt +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(call cov_file,test-simt-seeds.$$seed) || exit 1; \
	done

TESTS += test-simt test-simt-seeds
