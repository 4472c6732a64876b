# ============================================================================
# model.mk : Murphi models of the flow-context protocol
# ============================================================================

MODEL_BUILD  := $(BUILD)/model
MODEL_NAMES  := flow_message flow_pipeline
RUMUR        ?= rumur
MODEL_CC     ?= cc
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_RUMUR  := --deadlock-detection stuck

# Rule switches of each model; clearing one must give a counterexample
MODEL_RULES_flow_message  := RULE_LOCK_UNTIL_ACK RULE_IN_ORDER_ACCEPT \
                             RULE_PROBE_MISSES RULE_SWEEP_PROBE RULE_KICK_PROBE \
                             RULE_UNPARK_DRAINED RULE_RETURN_LIST RULE_NEW_DIRTY \
                             RULE_WRITTEN_BIT RULE_FAILED_KEEPS
MODEL_RULES_flow_pipeline := RULE_FORWARD_READ RULE_FORWARD_DECIDE RULE_REPLAY_STATE RULE_NEW_DIRTY \
                             RULE_WRITTEN_BIT

.PHONY: model model-rules $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

$(MODEL_BUILD)/%.c: model/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(MODEL_RUMUR) --output $@ $<

$(MODEL_BUILD)/%.run: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_BUILD)/%.run
	@status=0; $< > $(MODEL_BUILD)/$*.txt 2>&1 || status=$$?; \
	grep -A 3 "State Space Explored" $(MODEL_BUILD)/$*.txt; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.txt; then \
	  grep -A 2 "error trace for" $(MODEL_BUILD)/$*.txt; echo "FAIL model $*"; exit 1; fi; \
	echo "PASS model $*"

# Each rule is removed in turn and the model must then find an error.
# The miss-entry credit needs one miss entry to matter, so it is run there.
model-rules:
	@mkdir -p $(MODEL_BUILD)/rules
	@fail=0; \
	for model in $(MODEL_NAMES); do \
	  rules="$(MODEL_RULES_flow_message)"; \
	  if [ $$model = flow_pipeline ]; then rules="$(MODEL_RULES_flow_pipeline) RULE_MISS_CREDIT"; fi; \
	  for rule in $$rules; do \
	    variant=$(MODEL_BUILD)/rules/$$model.$$rule; \
	    sed -e "s/^\(  $$rule *\): 1;/\1: 0;/" model/$$model.m > $$variant.m; \
	    if [ $$rule = RULE_MISS_CREDIT ]; then \
	      sed -i -e "s/^\(  MISSES *\): 2;/\1: 1;/" -e "s/^\(  PACKETS *\): 3;/\1: 2;/" $$variant.m; fi; \
	    $(RUMUR) $(MODEL_RUMUR) --output $$variant.c $$variant.m && \
	    $(MODEL_CC) $(MODEL_CFLAGS) -o $$variant.run $$variant.c -lpthread || exit 1; \
	    $$variant.run > $$variant.txt 2>&1; \
	    if grep -q "No error found" $$variant.txt; then \
	      echo "FAIL $$model without $$rule: no counterexample"; fail=1; \
	    else \
	      echo "PASS $$model without $$rule: $$(grep -A 2 'error trace for' $$variant.txt | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	    fi; \
	  done; \
	done; \
	exit $$fail
