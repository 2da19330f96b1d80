# Murphi models of the shootdown protocol, run with rumur outside CI

MODEL_BUILD = $(BUILD)/model
MODEL_DIR := dv/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_LIMIT := 300
MODEL_SELECT ?=

# Each run is a name, a model and the constants it overrides. Liveness is left out of the
# runs whose proof phase alone would pass the time limit, and timinglookups repeats timing
# with lookups for that reason. A run that passed the limit is split into runs that allow its
# reset or early timeout in complementary ranges, which together reach every state that it
# reached.
MODEL_RUNS := \
  loss:sdn_protocol: \
  home:sdn_protocol:LOOKUPS_TILE1=true,LOSS_BUDGET=0 \
  early:sdn_protocol:LOSS_BUDGET=0,EARLY_BUDGET=1 \
  reset0:sdn_protocol:LOSS_BUDGET=0,TILE_RESET_BUDGET=1,RESET_LAST=0 \
  reset1:sdn_protocol:LOSS_BUDGET=0,TILE_RESET_BUDGET=1,RESET_FIRST=1 \
  seqreset0:sdn_protocol:LOSS_BUDGET=0,SEQ_RESET_BUDGET=1,RESET_LAST=0 \
  seqreset1:sdn_protocol:LOSS_BUDGET=0,SEQ_RESET_BUDGET=1,RESET_FIRST=1,RESET_LAST=1,CHECK_LIVENESS=false \
  seqreset2:sdn_protocol:LOSS_BUDGET=0,SEQ_RESET_BUDGET=1,RESET_FIRST=2 \
  earlyreset0:sdn_protocol:LOSS_BUDGET=0,EARLY_BUDGET=1,SEQ_RESET_BUDGET=1,RESET_LAST=0,FENCES_TILE0=0,CHECK_LIVENESS=false \
  earlyresetidle:sdn_protocol:LOSS_BUDGET=0,EARLY_BUDGET=1,SEQ_RESET_BUDGET=1,RESET_FIRST=1,RESET_DURING=2,FENCES_TILE0=0,CHECK_LIVENESS=false \
  earlyresetslot:sdn_protocol:LOSS_BUDGET=0,EARLY_BUDGET=1,EARLY_KIND=1,SEQ_RESET_BUDGET=1,RESET_FIRST=1,RESET_DURING=1,FENCES_TILE0=0,CHECK_LIVENESS=false \
  earlyresetseq:sdn_protocol:LOSS_BUDGET=0,EARLY_BUDGET=1,EARLY_KIND=2,SEQ_RESET_BUDGET=1,RESET_FIRST=1,RESET_DURING=1,FENCES_TILE0=0,CHECK_LIVENESS=false \
  sync:sdn_protocol:LOOKUPS=false,LOSS_BUDGET=0,EARLY_BUDGET=1,TILE_RESET_BUDGET=2,FENCES_TILE0=0,FENCES_TILE1=2 \
  silent:sdn_protocol:LOSS_BUDGET=2,FENCES_TILE1=0 \
  silent2:sdn_protocol:LOSS_BUDGET=2 \
  inbound:sdn_protocol:LOSS_BUDGET=0,INBOUND_TILE1=1 \
  hold:sdn_protocol:LOSS_BUDGET=0,FENCES_TILE0=2 \
  holdmerge:sdn_protocol:LOOKUPS_TILE1=true,LOSS_BUDGET=0,FENCES_TILE0=2,FENCES_TILE1=0,RESTART_LIMIT=0 \
  cancel:sdn_protocol:LOOKUPS=false,LOSS_BUDGET=0,EARLY_BUDGET=2,SLOT_RETRIES=1 \
  timing:sdn_protocol:LOOKUPS=false,TIMING_RAISED=true,LOSS_BUDGET=0,TILE_RESET_BUDGET=1 \
  timinglookups:sdn_protocol:TIMING_RAISED=true,LOSS_BUDGET=0,TILE_RESET_BUDGET=1,CHECK_LIVENESS=false \
  slice:sdn_slice:EARLY_BUDGET=0,CHECK_DISCARD_ANSWERED=false,CHECK_LIVENESS=false \
  sliceearly0:sdn_slice:FENCES=1,EARLY_PHASE=1,CHECK_DISCARD_ANSWERED=false \
  sliceearly1:sdn_slice:FENCES=1,EARLY_PHASE=2,CHECK_DISCARD_ANSWERED=false \
  slicediscard:sdn_slice:FENCES=1,CHECK_LIVENESS=false

# Runs that find a known fault of the design. Each must fail with a counterexample, and a
# time-out or a pass still fails the target.
MODEL_KNOWN_FAILURES :=

.PHONY: model
model:
	@command -v $(RUMUR) > /dev/null || (echo "model: $(RUMUR) is not on PATH (Debian package rumur)"; exit 1)
	@mkdir -p $(MODEL_BUILD)
	@for name in $(MODEL_SELECT); do \
	  echo " $(foreach run,$(MODEL_RUNS),$(firstword $(subst :, ,$(run)))) " | grep -q " $$name " \
	    || (echo "model: no run named $$name"; exit 1) || exit 1; \
	done
	@known_seen=0; \
	for run in $(MODEL_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; overrides=$${rest#*:}; \
	  if [ -n "$(MODEL_SELECT)" ] && ! echo " $(MODEL_SELECT) " | grep -q " $$name "; then continue; fi; \
	  known=0; for entry in $(MODEL_KNOWN_FAILURES); do [ "$$entry" = "$$name" ] && known=1; done; \
	  echo "model: $$name ($$model $${overrides//,/ })"; \
	  cp $(MODEL_DIR)/$$model.m $(MODEL_BUILD)/$$name.m; \
	  for pair in $${overrides//,/ }; do \
	    key=$${pair%%=*}; value=$${pair#*=}; \
	    grep -q "^  $$key: " $(MODEL_BUILD)/$$name.m || (echo "model: no constant $$key in $$model"; exit 1); \
	    sed -i "s/^  $$key: .*;/  $$key: $$value;/" $(MODEL_BUILD)/$$name.m; \
	  done; \
	  $(RUMUR) --quiet --deadlock-detection stuck --output $(MODEL_BUILD)/$$name.c \
	    $(MODEL_BUILD)/$$name.m || exit 1; \
	  $(MODEL_CC) -std=gnu11 -O2 -mcx16 -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread \
	    || exit 1; \
	  status=0; start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1 || status=$$?; \
	  grep "states, " $(MODEL_BUILD)/$$name.log | tail -1 || true; \
	  echo "model: $$name took $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -eq 124 ]; then echo "model: $$name ran past $(MODEL_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$$name.log; then \
	    grep -A2 "error trace for" $(MODEL_BUILD)/$$name.log | head -3 || true; \
	    if [ $$known -eq 1 ] && grep -q "error trace for" $(MODEL_BUILD)/$$name.log; then \
	      echo "model: $$name failed as a listed known issue, trace in $(MODEL_BUILD)/$$name.log"; \
	      known_seen=$$((known_seen + 1)); continue; \
	    fi; \
	    echo "model: $$name failed, trace in $(MODEL_BUILD)/$$name.log"; exit 1; \
	  fi; \
	  if [ $$known -eq 1 ]; then echo "model: $$name passed but is listed as a known issue"; exit 1; fi; \
	done; \
	if [ $$known_seen -gt 0 ]; then \
	  echo "model: every run passed except $$known_seen listed known issue(s)"; \
	else \
	  echo "model: every run passed"; \
	fi
