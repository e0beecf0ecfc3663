SCHED_BUILD := $(BUILD)/sched
SCHED_SEEDS := 1 2
SCHED_SOURCES := rtl/orw_pkg.sv rtl/orw_rfcwb_pkg.sv rtl/orw_sched_pkg.sv rtl/orw_pick_lowest.sv \
  rtl/orw_pick_rotate.sv rtl/orw_scoreboard_hazard.sv rtl/orw_scoreboard_ready.sv \
  rtl/orw_scoreboard_retire.sv rtl/orw_scoreboard.sv rtl/orw_sched_pick.sv rtl/orw_sched_issue.sv \
  rtl/orw_sched_slot.sv rtl/orw_sched.sv rtl/chk/orw_scoreboard_chk.sv \
  rtl/chk/orw_scoreboard_retire_chk.sv rtl/chk/orw_complete_chk.sv rtl/chk/orw_sched_chk.sv \
  rtl/chk/orw_sched_slot_chk.sv \
  dv/unit/sched/orw_sched_tb.sv

.PHONY: test-sched

$(SCHED_BUILD)/orw_sched_tb: $(SCHED_SOURCES) dv/unit/sched/unit.mk
	mkdir -p $(SCHED_BUILD)
	$(DV_VERILATE) $(DV_COVERAGE) --binary --timing --assert -j 2 --build-jobs 2 -CFLAGS -O0 -Irtl --top-module orw_sched_tb \
	  -Mdir $(SCHED_BUILD) -o orw_sched_tb $(SCHED_SOURCES)

test-sched: $(SCHED_BUILD)/orw_sched_tb
	@for seed in $(SCHED_SEEDS); do \
	  echo "test-sched: seed $$seed"; \
	  $(SCHED_BUILD)/orw_sched_tb +seed=$$seed +verilator+coverage+file+$(call cov_file,test-sched.$$seed) || exit 1; \
	done

TESTS += test-sched
