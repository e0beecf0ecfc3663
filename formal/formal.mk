SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# proof file and task of each check; a bounded proof gives its depth in its .sby file
FORMAL_CHECKS := orw_port_arb-full orw_port_arb-half orw_simt-prove orw_simt-cover orw_rfc-bmc \
  orw_rfc-cover orw_rfc-halfbmc orw_rfc-halfcover
FORMAL_STATUS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_CHECKS)))

# checks too slow for CI, run by make formal-slow
FORMAL_SLOW_CHECKS := orw_rfc-narrowbmc orw_rfc-narrowcover
FORMAL_SLOW_STATUS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_SLOW_CHECKS)))

.PHONY: formal formal-slow $(FORMAL_STATUS) $(FORMAL_SLOW_STATUS)

# Every check runs. A status other than PASS fails the target unless the known-issues list
# names the check in its first column (for example ``formal-orw_simt-cover``).
define formal_report
	@fail=0; \
	for check in $(1); do \
	  status=$$(cat $(FORMAL_BUILD)/$$check.status); \
	  seconds=$$(grep -o 'Elapsed clock time.*(\([0-9]*\))' $(FORMAL_BUILD)/$$check/logfile.txt 2>/dev/null | \
	    grep -o '([0-9]*)' | tr -d '()'); \
	  if [ "$$status" = PASS ]; then \
	    echo "formal: $$check: PASS in $${seconds:-?} s"; \
	  elif grep -q "^   \* - \`\`formal-$$check\`\`$$" $(KNOWN_ISSUES); then \
	    echo "formal: $$check: $$status in $${seconds:-?} s, known issue"; \
	  else \
	    echo "formal: $$check: $$status in $${seconds:-?} s"; fail=1; \
	  fi; \
	done; \
	exit $$fail
endef

formal: $(FORMAL_STATUS)
	$(call formal_report,$(FORMAL_CHECKS))

formal-slow: $(FORMAL_SLOW_STATUS)
	$(call formal_report,$(FORMAL_SLOW_CHECKS))

# one check by its name, such as formal-orw_rfc-bmc
FORMAL_CHECK_TARGETS := $(addprefix formal-,$(FORMAL_CHECKS) $(FORMAL_SLOW_CHECKS))
.PHONY: $(FORMAL_CHECK_TARGETS)
$(FORMAL_CHECK_TARGETS): formal-%: $(FORMAL_BUILD)/%.status
	$(call formal_report,$*)

$(FORMAL_STATUS) $(FORMAL_SLOW_STATUS): $(FORMAL_BUILD)/%.status:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$$(echo $* | sed 's/-[a-z]*$$//'); task=$$(echo $* | sed 's/.*-//'); \
	if $(SBY) -f formal/$$proof.sby -d $(FORMAL_BUILD)/$* $$task > $(FORMAL_BUILD)/$*.log 2>&1; then \
	  echo PASS > $@; \
	else \
	  grep -o 'DONE (.*)' $(FORMAL_BUILD)/$*.log | tail -n 1 > $@; \
	  [ -s $@ ] || echo "ERROR (no status, see $(FORMAL_BUILD)/$*.log)" > $@; \
	fi

# The proofs' property modules, bound into the unit testbenches and run by the simulator
FORMAL_SIM_BUILD := $(BUILD)/formal-sim
FORMAL_SIM_RUNS := rfc-0 rfc-1 simt-0 port_arb-0 port_arb-1

FORMAL_SIM_FILES_rfc := rtl/orw_pkg.sv rtl/orw_rfcwb_pkg.sv rtl/orw_skid.sv rtl/orw_rfc.sv \
  rtl/orw_wb.sv rtl/orw_wb_decide.sv rtl/orw_wb_half.sv rtl/orw_wb_queue.sv rtl/orw_wb_stage2.sv \
  rtl/chk/orw_rfc_props.sv rtl/chk/orw_rfcwb_props.sv formal/orw_rfc_sim_binds.sv \
  dv/unit/rfc/tb_rfc.sv
FORMAL_SIM_FILES_simt = $(SIMT_RTL) $(SIMT_TB)
FORMAL_SIM_FILES_port_arb := rtl/orw_pkg.sv rtl/orw_port_arb_port.sv rtl/orw_port_arb.sv \
  rtl/chk/orw_port_arb_chk.sv rtl/chk/orw_port_arb_props.sv rtl/chk/orw_port_arb_sfu_props.sv \
  dv/unit/port_arb/tb_port_arb.sv

.PHONY: formal-sim $(addprefix formal-sim-,$(FORMAL_SIM_RUNS))

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIM_RUNS))

TESTS += $(addprefix formal-sim-,$(FORMAL_SIM_RUNS))

# the run's name is the unit and the HalfRate value, which the SIMT unit does not take
$(addprefix formal-sim-,$(FORMAL_SIM_RUNS)): formal-sim-%:
	@mkdir -p $(FORMAL_SIM_BUILD)/$*
	@unit=$(firstword $(subst -, ,$*)); rate=$(lastword $(subst -, ,$*)); \
	files="$(foreach file,$(FORMAL_SIM_FILES_$(firstword $(subst -, ,$*))),$(CURDIR)/$(file))"; \
	if [ $$unit = simt ]; then parameters=; else parameters="-G HalfRate=$$rate"; fi; \
	if (cd $(FORMAL_SIM_BUILD)/$* && $(FORMAL_SIM) $$files --top tb_$$unit $$parameters +seed=1) \
	    > $(FORMAL_SIM_BUILD)/$*.log 2>&1; then \
	  echo "formal-sim: $*: PASS"; \
	else \
	  echo "formal-sim: $*: FAIL, see $(FORMAL_SIM_BUILD)/$*.log"; exit 1; \
	fi
