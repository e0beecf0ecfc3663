# Murphi models of the RFC and LSU port protocols, run outside CI

MODEL_DIR := build/model
MODEL_NAMES := rfc_msg rfc_pipe lsu_order
MODEL_RUMUR := rumur
MODEL_RUMUR_FLAGS := --threads 2 --deadlock-detection stuck
MODEL_CC := gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_SECONDS := 300

# model, variant name and the switches turned off in its copy
MODEL_VARIANTS := \
  rfc_pipe:one_alloc:FIX_ONE_ALLOC \
  rfc_pipe:hit_victim:FIX_HIT_VICTIM \
  rfc_pipe:flush_dirty:FIX_FLUSH_DIRTY \
  rfc_pipe:stage_victim:FIX_STAGE_VICTIM:HALF_RESULTS \
  rfc_pipe:lock_victim:FIX_LOCK_VICTIM \
  rfc_pipe:stage_match:FIX_STAGE_MATCH \
  rfc_pipe:stage_flush:FIX_STAGE_FLUSH \
  rfc_pipe:flush_issue:FIX_FLUSH_ISSUE \
  rfc_msg:msg_claim_victim:FIX_CLAIM_VICTIM \
  rfc_msg:msg_lock_victim:FIX_LOCK_VICTIM \
  rfc_msg:msg_flush_dirty:FIX_FLUSH_DIRTY \
  rfc_msg:msg_flush_lock:FIX_FLUSH_LOCK \
  rfc_msg:msg_stage_flush:FIX_STAGE_FLUSH \
  rfc_msg:msg_stage_match:FIX_STAGE_MATCH \
  lsu_order:lsu_port_order:FIX_PORT_ORDER \
  lsu_order:lsu_half_together:FIX_HALF_TOGETHER \
  lsu_order:lsu_store_ack:FIX_STORE_ACK \
  lsu_order:lsu_discard:FIX_DISCARD \
  lsu_order:lsu_discard_order:FIX_DISCARD_ORDER \
  lsu_order:lsu_discard_no_wait:FIX_DISCARD_NO_WAIT \
  lsu_order:lsu_discard_warp:FIX_DISCARD_WARP \
  lsu_order:lsu_reset_discard:FIX_RESET_DISCARD \
  lsu_order:lsu_reset_answers:FIX_RESET_ANSWERS \
  lsu_order:lsu_reset_accesses:FIX_RESET_ACCESSES \
  lsu_order:lsu_present_order:FIX_PRESENT_ORDER \
  lsu_order:lsu_half_adjacent:FIX_HALF_ADJACENT \
  lsu_order:lsu_send_high:FIX_SEND_HIGH \
  lsu_order:lsu_withdraw:FIX_WITHDRAW \
  lsu_order:lsu_store_wait:FIX_STORE_WAIT \
  lsu_order:lsu_bar_wait:FIX_BAR_WAIT \
  lsu_order:lsu_done_after_drain:FIX_DONE_AFTER_DRAIN \
  lsu_order:lsu_done_before_launch:FIX_DONE_BEFORE_LAUNCH

.PHONY: model model-cex

# every run must end with no error found inside the time limit
model:
	@mkdir -p $(MODEL_DIR)
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  $(MODEL_RUMUR) $(MODEL_RUMUR_FLAGS) --output $(MODEL_DIR)/$$name.c model/$$name.m \
	    && $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread \
	    || { echo "model $$name: build failed"; status=1; continue; }; \
	  timeout $(MODEL_SECONDS) $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $(MODEL_DIR)/$$name.log; then \
	    echo "model $$name: pass, $$(grep -E '^[[:space:]]*[0-9]+ states' $(MODEL_DIR)/$$name.log)"; \
	  else \
	    echo "model $$name: FAIL (exit $$rc, see $(MODEL_DIR)/$$name.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# each fix switched off must give a counterexample
model-cex:
	@mkdir -p $(MODEL_DIR)/cex
	@status=0; \
	for variant in $(MODEL_VARIANTS); do \
	  set -- $$(echo $$variant | tr ':' ' '); \
	  base=$$1; name=$$2; shift 2; \
	  out=$(MODEL_DIR)/cex/$$name; \
	  cp model/$$base.m $$out.m; \
	  for switch in "$$@"; do sed -i "s/^  $$switch : true;/  $$switch : false;/" $$out.m; \
	    grep -q "^  $$switch : false;" $$out.m \
	      || { echo "model-cex $$name: switch $$switch not found"; status=1; continue 2; }; done; \
	  $(MODEL_RUMUR) $(MODEL_RUMUR_FLAGS) --output $$out.c $$out.m \
	    && $(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread \
	    || { echo "model-cex $$name: build failed"; status=1; continue; }; \
	  timeout $(MODEL_SECONDS) $$out > $$out.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 1 ] && grep -q -e "error trace" -e "liveness property .* violated" $$out.log; then \
	    echo "model-cex $$name: counterexample, $$(awk '/error trace for the error/ {f = 1; next} /liveness property .* violated/ {sub(/^[ \t]+/, ""); print; exit} f && NF {sub(/^[ \t]+/, ""); print; exit}' $$out.log)"; \
	  else \
	    echo "model-cex $$name: FAIL, no counterexample (exit $$rc)"; status=1; \
	  fi; \
	done; \
	exit $$status
