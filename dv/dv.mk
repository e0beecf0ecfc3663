DV_BUILD := $(BUILD)/dv
DV_PYTHON ?= python3
DV_ASM := $(DV_PYTHON) dv/asm/orw_asm.py
DV_CHECK := $(DV_PYTHON) dv/scripts/check_kernels.py
DV_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra

DV_MODEL_SRC := $(wildcard dv/model/*.cpp)
DV_MODEL_LIB := $(filter-out dv/model/orw_run.cpp,$(DV_MODEL_SRC))
DV_HARNESS_SRC := $(wildcard dv/harness/*.cpp)
DV_KERNELS := dct cordic angle
DV_DIRECTED := $(filter-out $(DV_KERNELS),$(basename $(notdir $(wildcard dv/tests/cases/*.s))))
DV_IMAGES := $(addprefix $(DV_BUILD)/,$(addsuffix .img,$(DV_KERNELS) $(DV_DIRECTED)))
# directed programs whose only top-level run has options of its own
DV_OWN_RUN := reset_discard
DV_PLAIN := $(filter-out $(DV_OWN_RUN),$(DV_DIRECTED))
DV_SEEDS := 1 2 3

# DV_CONFIG overrides .config keys of every run of a program image, as key=value items separated by commas
DV_CONFIG ?=
DV_CONFIG_FLAGS = $(addprefix --config ,$(DV_CONFIG))

# programs run a second time under a test name of their own, each given as the program and its overrides
DV_VARIANTS := spin_lock_q255 spin_lock_ifelse_q255
DV_VARIANT_spin_lock_q255 := spin_lock yield_quantum=255
DV_VARIANT_spin_lock_ifelse_q255 := spin_lock_ifelse yield_quantum=255
dv_variant_program = $(word 1,$(DV_VARIANT_$(1)))
dv_variant_config = $(word 2,$(DV_VARIANT_$(1)))

# One build of each testbench and variant serves the tests and the coverage report, so every
# build counts lines, branches and cover points.
DV_VERILATE ?= $(VERILATOR)
DV_COVERAGE ?= --coverage-line --coverage-user
# The generated model is large, so only its per-cycle code is optimized, and it is compiled in
# parallel. Its functions are cut at DV_SPLIT_STATEMENTS statements, because the compiler takes
# far longer over the longest uncut ones (51,000 lines) than over the same code in pieces.
DV_JOBS ?= $(shell nproc)
DV_SPLIT_STATEMENTS := 500
DV_VFLAGS := --cc --exe --build -j $(DV_JOBS) --build-jobs $(DV_JOBS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  --output-split-cfuncs $(DV_SPLIT_STATEMENTS) --assert -Wno-fatal --x-assign unique --x-initial unique \
  -O3 --top-module $(TOP) $(LINT_WAIVERS) -f $(SIM_F) -f $(CHK_F)

# Every C++ build of a simulator goes through the compiler cache when one is installed. The cache
# and its base folder are taken from the environment first, so that the mutant copies below this
# build folder share the cache of the repository and recompile only what their line changes.
DV_CCACHE ?= $(shell command -v ccache)
ifneq ($(DV_CCACHE),)
export OBJCACHE ?= $(DV_CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

DV_SIM_FULL := $(DV_BUILD)/full/Vorw_top
DV_SIM_HALF := $(DV_BUILD)/half/Vorw_top
DV_COV = --coverage $(call cov_file,$@$${seed:+.$$seed})

# containment in CI runs a shorter span than the million cycles of dv-top-containment-full
DV_CONTAIN_CYCLES := 100000

.PHONY: dv-model dv-model-mix dv-model-directed dv-top-mix dv-top-mix-rfc-off dv-top-mix-half dv-top-reset \
  dv-top-rand-init dv-top-directed $(addprefix dv-top-,$(DV_PLAIN)) dv-top-containment dv-top-containment-full \
  dv-top-regs dv-top-regs-half dv-top-queue_pop dv-top-queue_pop-half dv-top-first-launch dv-top-reset-eager \
  dv-top-targets

$(DV_BUILD)/%.img: dv/tests/cases/%.s dv/asm/orw_asm.py
	@mkdir -p $(DV_BUILD)
	$(DV_ASM) $< -o $@

$(DV_BUILD)/orw_run: $(DV_MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(DV_BUILD)
	$(CXX) $(DV_CXXFLAGS) -Idv/model -o $@ $(DV_MODEL_SRC)

$(DV_BUILD)/%/Vorw_top: $(DV_HARNESS_SRC) $(wildcard dv/harness/*.h) include/orw_regs.h $(DV_MODEL_LIB) $(wildcard dv/model/*.h) \
  $(shell cat $(RTL_F) $(SIM_F) $(CHK_F) 2>/dev/null | grep -v '^-')
	@mkdir -p $(DV_BUILD)/$*
	$(DV_VERILATE) $(DV_COVERAGE) $(DV_VFLAGS) -GHalfRate=$(if $(filter half%,$*),1,0) --Mdir $(DV_BUILD)/$* \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness -I$(CURDIR)/include -DORW_HALF_RATE=$(if $(filter half%,$*),1,0)" \
	  $(addprefix $(CURDIR)/,$(DV_HARNESS_SRC) $(DV_MODEL_LIB))

# model alone: kernels against SciPy and NumPy, directed programs against their own expectations
dv-model: dv-model-mix dv-model-directed

dv-model-mix: $(DV_BUILD)/orw_run $(DV_IMAGES)
	@for seed in $(DV_SEEDS); do \
	  $(DV_BUILD)/orw_run --mix $(DV_BUILD) --seed $$seed --dump $(DV_BUILD)/model_mix_$$seed.dump && \
	  $(DV_CHECK) $(DV_BUILD)/model_mix_$$seed.dump || exit 1; \
	done

dv-model-directed: $(DV_BUILD)/orw_run $(DV_IMAGES)
	@for name in $(DV_DIRECTED); do \
	  echo "== $$name"; $(DV_BUILD)/orw_run --image $(DV_BUILD)/$$name.img $(DV_CONFIG_FLAGS) || exit 1; \
	done
	@$(foreach variant,$(DV_VARIANTS),echo "== $(variant)"; \
	  $(DV_BUILD)/orw_run --image $(DV_BUILD)/$(call dv_variant_program,$(variant)).img \
	    --config $(call dv_variant_config,$(variant)) $(DV_CONFIG_FLAGS) || exit 1;)

# the top level in simulation
dv-top-mix: $(DV_SIM_FULL) $(DV_IMAGES)
	$(DV_SIM_FULL) --mix $(DV_BUILD) --seed 1 --rfc 1 --rate-window 2000 $(DV_COV) --dump $(DV_BUILD)/top_mix.dump
	$(DV_CHECK) $(DV_BUILD)/top_mix.dump

dv-top-mix-rfc-off: $(DV_SIM_FULL) $(DV_IMAGES)
	$(DV_SIM_FULL) --mix $(DV_BUILD) --seed 1 --rfc 0 $(DV_COV) --dump $(DV_BUILD)/top_mix_rfc_off.dump
	$(DV_CHECK) $(DV_BUILD)/top_mix_rfc_off.dump

dv-top-mix-half: $(DV_SIM_HALF) $(DV_IMAGES)
	$(DV_SIM_HALF) --mix $(DV_BUILD) --seed 2 $(DV_COV) --dump $(DV_BUILD)/top_mix_half.dump
	$(DV_CHECK) $(DV_BUILD)/top_mix_half.dump

dv-top-reset: $(DV_SIM_FULL) $(DV_IMAGES)
	$(DV_SIM_FULL) --mix $(DV_BUILD) --seed 3 --reset-at 3000 $(DV_COV) --dump $(DV_BUILD)/top_reset.dump
	$(DV_CHECK) $(DV_BUILD)/top_reset.dump

dv-top-rand-init: $(DV_SIM_FULL) $(DV_IMAGES)
	@for seed in 11 12; do \
	  $(DV_SIM_FULL) --mix $(DV_BUILD) --seed $$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(DV_COV) \
	    --dump $(DV_BUILD)/top_rand_$$seed.dump && $(DV_CHECK) $(DV_BUILD)/top_rand_$$seed.dump || exit 1; \
	done

$(addprefix dv-top-,$(DV_PLAIN)): dv-top-%: $(DV_SIM_FULL) $(DV_BUILD)/%.img
	$(DV_SIM_FULL) --image $(DV_BUILD)/$*.img --seed 5 $(DV_CONFIG_FLAGS) $(DV_COV)

# shared-port contention and a trap beside the sfu at half rate, where the partitions share one sfu credit,
# a kill that follows the exit event of its warp, the group switches of the control flow, and the limits of the
# code window
DV_HALF_DIRECTED := port_stream sfu_trap exit_then_kill spin_lock spin_lock_ifelse \
  branch_uniform brx_unique brx_misaligned bsync_pass exit_release deadlock yield_pair bsync_pair quantum_write \
  kill_select trap_select pc_limit_pair pc_limit_pair_end pc_limit_line

$(addsuffix -half,$(addprefix dv-top-,$(DV_HALF_DIRECTED))): dv-top-%-half: $(DV_SIM_HALF) $(DV_BUILD)/%.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/$*.img --seed 5 $(DV_CONFIG_FLAGS) $(DV_COV)

TESTS += $(addsuffix -half,$(addprefix dv-top-,$(DV_HALF_DIRECTED)))

# the variants, at both rates
define dv_variant_rule
dv-top-$(1): $$(DV_SIM_FULL) $$(DV_BUILD)/$(2).img
	$$(DV_SIM_FULL) --image $$(DV_BUILD)/$(2).img --seed 5 --config $(3) $$(DV_CONFIG_FLAGS) $$(DV_COV)

dv-top-$(1)-half: $$(DV_SIM_HALF) $$(DV_BUILD)/$(2).img
	$$(DV_SIM_HALF) --image $$(DV_BUILD)/$(2).img --seed 5 --config $(3) $$(DV_CONFIG_FLAGS) $$(DV_COV)
endef

$(foreach variant,$(DV_VARIANTS),$(eval $(call dv_variant_rule,$(variant),$(call dv_variant_program,$(variant)),$(call \
  dv_variant_config,$(variant)))))

.PHONY: $(addprefix dv-top-,$(DV_VARIANTS)) $(addsuffix -half,$(addprefix dv-top-,$(DV_VARIANTS)))
TESTS += $(addprefix dv-top-,$(DV_VARIANTS)) $(addsuffix -half,$(addprefix dv-top-,$(DV_VARIANTS)))

dv-top-directed: $(addprefix dv-top-,$(DV_PLAIN) $(DV_VARIANTS))

TESTS += dv-model-mix dv-model-directed dv-top-mix dv-top-mix-rfc-off dv-top-reset dv-top-rand-init \
  $(addprefix dv-top-,$(DV_PLAIN)) dv-top-mix-half

# fuzzed words in 8 warps beside 40 kernel warps, which are relaunched until the span ends
dv-top-containment: $(DV_SIM_FULL) $(DV_IMAGES)
	$(DV_SIM_FULL) --containment $(DV_BUILD) --seed 7 --run-cycles $(DV_CONTAIN_CYCLES) --fuzz-bound 64 $(DV_COV) \
	  --dump $(DV_BUILD)/top_containment.dump
	$(DV_CHECK) $(DV_BUILD)/top_containment.dump

dv-top-containment-full: $(DV_SIM_FULL) $(DV_IMAGES)
	$(DV_SIM_FULL) --containment $(DV_BUILD) --seed 8 --run-cycles 1000000 --max-cycles 1500000 --fuzz-bound 64 $(DV_COV) \
	  --dump $(DV_BUILD)/top_containment_full.dump
	$(DV_CHECK) $(DV_BUILD)/top_containment_full.dump

# register block through APB, with no warp running
dv-top-regs: $(DV_SIM_FULL)
	$(DV_SIM_FULL) --regs $(DV_COV)

dv-top-regs-half: $(DV_SIM_HALF)
	$(DV_SIM_HALF) --regs $(DV_COV)

# ERRQ_POP placed cycle by cycle around a record that reaches a full queue, and irq after a pop
dv-top-queue_pop: $(DV_SIM_FULL)
	$(DV_SIM_FULL) --queue-pop $(DV_COV)

dv-top-queue_pop-half: $(DV_SIM_HALF)
	$(DV_SIM_HALF) --queue-pop $(DV_COV)

# a launch handshake in the first cycle after reset, which the interface allows on every port
dv-top-first-launch: $(DV_SIM_FULL)
	$(DV_SIM_FULL) --first-launch $(DV_COV)

# a launch, an APB access and a fetch in the first cycle after each reset, one of them in mid-traffic
dv-top-reset-eager: $(DV_SIM_FULL) $(DV_IMAGES)
	$(DV_SIM_FULL) --mix $(DV_BUILD) --seed 4 --reset-at 2500 --eager $(DV_COV) --dump $(DV_BUILD)/top_reset_eager.dump
	$(DV_CHECK) $(DV_BUILD)/top_reset_eager.dump

# issue rate and bank reads against the requirement's targets, over the steady-state window of the mix run
# with every CTA relaunched as it exits, and the rate of one launch of the 48 warps beside it
DV_TARGET_CTAS := 64

dv-top-targets: $(DV_SIM_FULL) $(DV_IMAGES)
	@status=0; \
	$(DV_SIM_FULL) --mix $(DV_BUILD) --seed 1 --rfc 1 --coverage $(call cov_file,$@.shot) \
	  --dump $(DV_BUILD)/targets_shot.dump > $(DV_BUILD)/targets_shot.log; \
	for rfc in 1 0; do \
	  $(DV_SIM_FULL) --mix $(DV_BUILD) --seed 1 --rfc $$rfc --ctas $(DV_TARGET_CTAS) --rate-window 5000 \
	    --coverage $(call cov_file,$@.$$rfc) --dump $(DV_BUILD)/targets_rfc_$$rfc.dump > $(DV_BUILD)/targets_rfc_$$rfc.log; \
	done; \
	for run in shot rfc_1 rfc_0; do \
	  $(DV_CHECK) $(DV_BUILD)/targets_$$run.dump || status=1; \
	done; \
	$(DV_PYTHON) dv/scripts/targets.py $(DV_BUILD)/targets_shot.log $(DV_BUILD)/targets_rfc_1.log \
	  $(DV_BUILD)/targets_rfc_0.log || status=1; \
	exit $$status

TESTS += dv-top-containment dv-top-regs dv-top-regs-half dv-top-queue_pop dv-top-queue_pop-half dv-top-first-launch \
  dv-top-reset-eager dv-top-targets

# issue, operand and wake-up budgets of one dependent chain per partition, with the RFC on and off
dv-top-latency: $(DV_SIM_FULL) $(DV_BUILD)/latency_chain.img
	@status=0; for rfc in 1 0; do \
	  echo "== RFC_EN $$rfc"; \
	  $(DV_SIM_FULL) --image $(DV_BUILD)/latency_chain.img --seed 5 --stall 0 --rfc $$rfc --latency $(DV_CONFIG_FLAGS) \
	    $(DV_COV) || status=1; \
	done; exit $$status

# promotion and quantum demotion from reset and from a reset in mid-traffic, at a short quantum and the longest;
# the order variant also checks that each quantum demotes the warp bound longest
dv-top-picks: $(DV_SIM_FULL) $(DV_BUILD)/pick_rotation.img
	@status=0; for run in "128 1200" "0xffff 1500"; do \
	  set -- $$run; echo "== QUANTUM $$1, reset at $$2"; \
	  $(DV_SIM_FULL) --image $(DV_BUILD)/pick_rotation.img --seed 5 --stall 0 --launch-gap 16 --picks --quantum $$1 \
	    --reset-at $$2 $(DV_CONFIG_FLAGS) $(DV_COV) || status=1; \
	done; exit $$status

dv-top-picks-order: $(DV_SIM_FULL) $(DV_BUILD)/pick_rotation.img
	$(DV_SIM_FULL) --image $(DV_BUILD)/pick_rotation.img --seed 5 --stall 0 --launch-gap 16 --picks-order --quantum 128 \
	  --reset-at 1200 $(DV_CONFIG_FLAGS) $(DV_COV)

.PHONY: dv-top-latency dv-top-picks dv-top-picks-order
TESTS += dv-top-latency dv-top-picks dv-top-picks-order

# poisoned results at half rate; in the second, younger instructions lie between their two port transfers and
# each slot is launched again at once
dv-top-trap_poison-half: $(DV_SIM_HALF) $(DV_BUILD)/trap_poison.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/trap_poison.img --seed 5 $(DV_CONFIG_FLAGS) $(DV_COV)

dv-top-poison_halves-half: $(DV_SIM_HALF) $(DV_BUILD)/poison_halves.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/poison_halves.img --seed 5 --halves $(DV_CONFIG_FLAGS) $(DV_COV)

.PHONY: dv-top-trap_poison-half dv-top-poison_halves-half
TESTS += dv-top-trap_poison-half dv-top-poison_halves-half

# the first pick of a partition whose warps all wait on the shared SFU credit, after reset and after a reset in mid-run
dv-top-first-pick-half: $(DV_SIM_HALF) $(DV_BUILD)/first_pick.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/first_pick.img --seed 5 --stall 0 --launch-gap 100 --hold-sfu 1100 \
	  --reset-at 1125 $(DV_CONFIG_FLAGS) $(DV_COV)

.PHONY: dv-top-first-pick-half
TESTS += dv-top-first-pick-half

# the issue-stage cases of the design review without random stalls, so results meet in the cycles the cases name
DV_ISSUE_CASES := cancel_livelock entry_wrap bssy_bra

dv-top-issue-cases: $(DV_SIM_FULL) $(addprefix $(DV_BUILD)/,$(addsuffix .img,$(DV_ISSUE_CASES)))
	@status=0; for name in $(DV_ISSUE_CASES); do \
	  echo "== $$name"; \
	  $(DV_SIM_FULL) --image $(DV_BUILD)/$$name.img --seed 5 --stall 0 $(DV_CONFIG_FLAGS) $(DV_COV) || status=1; \
	done; exit $$status

.PHONY: dv-top-issue-cases
TESTS += dv-top-issue-cases

# trap precision and squashed dispatches, and two warps that request a trap in one cycle, at both rates
DV_SQUASH_DIRECTED := trap_seen_ctrl trap_seen_brx trap_young_switch squash_port sfu_drop trap_watchdog_store lsu_discard \
  trap_seen_aim sfu_corner trap_pair trap_pair_cross

.PHONY: $(addsuffix -half,$(addprefix dv-top-,$(DV_SQUASH_DIRECTED)))

$(addsuffix -half,$(addprefix dv-top-,$(DV_SQUASH_DIRECTED))): dv-top-%-half: $(DV_SIM_HALF) $(DV_BUILD)/%.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/$*.img --seed 5 $(DV_CONFIG_FLAGS) $(DV_COV)

TESTS += $(addsuffix -half,$(addprefix dv-top-,$(DV_SQUASH_DIRECTED)))

# loads and stores that pass each other's results, their discard after a fault and their withdrawal under the
# watchdog, at both rates
DV_STORE_DIRECTED := store_load_order trap_load_stores trap_store_load poison_store_halves trap_kill_stores \
  switch_store_order store_poison_meet trap_watchdog_poison watchdog_port_hold

.PHONY: $(addsuffix -half,$(addprefix dv-top-,$(DV_STORE_DIRECTED)))

$(addsuffix -half,$(addprefix dv-top-,$(DV_STORE_DIRECTED))): dv-top-%-half: $(DV_SIM_HALF) $(DV_BUILD)/%.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/$*.img --seed 5 $(DV_CONFIG_FLAGS) $(DV_COV)

TESTS += $(addsuffix -half,$(addprefix dv-top-,$(DV_STORE_DIRECTED)))

# a healthy warp beside warps that trap and leave, and watchdog records of warps that never issued, at half rate
DV_LEAVE_DIRECTED := healthy_after_traps healthy_beside_traps watchdog_launch_pc

.PHONY: $(addsuffix -half,$(addprefix dv-top-,$(DV_LEAVE_DIRECTED)))

$(addsuffix -half,$(addprefix dv-top-,$(DV_LEAVE_DIRECTED))): dv-top-%-half: $(DV_SIM_HALF) $(DV_BUILD)/%.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/$*.img --seed 5 $(DV_CONFIG_FLAGS) $(DV_COV)

TESTS += $(addsuffix -half,$(addprefix dv-top-,$(DV_LEAVE_DIRECTED)))

# a reset while a warp's accesses are discarded after a poisoned answer, placed by the harness in that state,
# with the next launch in the first cycle after it
dv-top-reset_discard: $(DV_SIM_FULL) $(DV_BUILD)/reset_discard.img
	$(DV_SIM_FULL) --image $(DV_BUILD)/reset_discard.img --seed 5 --reset-in-discard --eager $(DV_CONFIG_FLAGS) $(DV_COV)

dv-top-reset_discard-half: $(DV_SIM_HALF) $(DV_BUILD)/reset_discard.img
	$(DV_SIM_HALF) --image $(DV_BUILD)/reset_discard.img --seed 5 --reset-in-discard --eager $(DV_CONFIG_FLAGS) $(DV_COV)

.PHONY: dv-top-reset_discard dv-top-reset_discard-half
TESTS += dv-top-reset_discard dv-top-reset_discard-half

# random programs from a seed, a few in CI; DV_RAND_SEEDS or DV_RAND_HALF_SEEDS runs others, DV_RAND_POISON=1
# answers a few loads and stores of some warps with poison, and DV_RAND_DEADLOCK=1 makes a few warps trap with a
# convergence deadlock
DV_RAND_SEEDS ?= 1 2 3
DV_RAND_HALF_SEEDS ?= 4 5 6
DV_RAND_POISON ?=
DV_RAND_DEADLOCK ?=
DV_RAND_GEN := $(DV_PYTHON) dv/scripts/rand_program.py $(if $(DV_RAND_POISON),--poison) $(if $(DV_RAND_DEADLOCK),--deadlock)

define dv_rand_rule
$(1): $(2) dv/scripts/rand_program.py dv/asm/orw_asm.py
	@mkdir -p $$(DV_BUILD)/rand; status=0; for seed in $(3); do \
	  name=$$(DV_BUILD)/rand/$(4)_$$$$seed; \
	  echo "== seed $$$$seed"; \
	  if $$(DV_RAND_GEN) --seed $$$$seed -o $$$$name.s && $$(DV_ASM) --scramble-hints $$$$seed $$$$name.s -o $$$$name.img && \
	    $(2) --image $$$$name.img --seed $$$$seed $$(DV_CONFIG_FLAGS) $$(DV_COV) > $$$$name.log 2>&1; then \
	    grep -E '^(harness|checks):' $$$$name.log; \
	  else \
	    grep -E 'ERROR|FAIL' $$$$name.log | head -20; status=1; \
	    echo "seed $$$$seed failed, program $$$$name.s, log $$$$name.log; rerun with make $(1) $(5)=$$$$seed"; \
	  fi; \
	done; exit $$$$status
endef

$(eval $(call dv_rand_rule,dv-top-rand,$(DV_SIM_FULL),$(DV_RAND_SEEDS),full,DV_RAND_SEEDS))
$(eval $(call dv_rand_rule,dv-top-rand-half,$(DV_SIM_HALF),$(DV_RAND_HALF_SEEDS),half,DV_RAND_HALF_SEEDS))

.PHONY: dv-top-rand dv-top-rand-half
TESTS += dv-top-rand dv-top-rand-half
