SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# proof file and task of each check; a bounded proof gives its depth in its .sby file
FORMAL_CHECKS := orw_port_arb-full orw_port_arb-half orw_simt-prove orw_simt-cover orw_rfc-bmc
FORMAL_STATUS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_CHECKS)))

.PHONY: formal $(FORMAL_STATUS)

# Every check runs. A status other than PASS fails the target unless the known-issues list
# names the check (for example ``formal-orw_simt-cover``).
formal: $(FORMAL_STATUS)
	@fail=0; \
	for check in $(FORMAL_CHECKS); do \
	  status=$$(cat $(FORMAL_BUILD)/$$check.status); \
	  if [ "$$status" = PASS ]; then \
	    echo "formal: $$check: PASS"; \
	  elif grep -q "\`\`formal-$$check\`\`" $(KNOWN_ISSUES); then \
	    echo "formal: $$check: $$status, known issue"; \
	  else \
	    echo "formal: $$check: $$status"; fail=1; \
	  fi; \
	done; \
	exit $$fail

$(FORMAL_STATUS): $(FORMAL_BUILD)/%.status:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$$(echo $* | sed 's/-[a-z]*$$//'); task=$$(echo $* | sed 's/.*-//'); \
	if $(SBY) -f formal/$$proof.sby -d $(FORMAL_BUILD)/$* $$task > $(FORMAL_BUILD)/$*.log 2>&1; then \
	  echo PASS > $@; \
	else \
	  grep -o 'DONE (.*)' $(FORMAL_BUILD)/$*.log | tail -n 1 > $@; \
	  [ -s $@ ] || echo "ERROR (no status, see $(FORMAL_BUILD)/$*.log)" > $@; \
	fi
