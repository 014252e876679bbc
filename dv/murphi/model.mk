# Murphi models of the replay protocol, run by make model outside CI
RUMUR ?= rumur
MODEL_CC ?= cc
MODELS := wk_acknak wk_replay_pipe
MODEL_DIR := $(BUILD)/murphi

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))
	@echo "all models passed: $(MODELS)"

MODEL_THREADS ?= 2

# The protocol model keeps a rule enabled in every state it may rest in, so only
# a state with no enabled rule at all is a deadlock, and its liveness property
# checks progress. The pipeline model has an idle cycle in every state, so a
# state from which no rule leads anywhere else is its deadlock.
MODEL_DEADLOCK_wk_acknak := stuck
MODEL_DEADLOCK_wk_replay_pipe := stuttering

define MODEL_RULES
$(MODEL_DIR)/$(1): dv/murphi/$(1).m
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (apt package rumur)"; exit 1; }
	mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection $(MODEL_DEADLOCK_$(1)) \
	  --output $(MODEL_DIR)/$(1).c $$<
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $$@ $(MODEL_DIR)/$(1).c -lpthread

model-$(1): $(MODEL_DIR)/$(1)
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (apt package rumur)"; exit 1; }
	@start=$$$$(date +%s); \
	if $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log 2>&1 && grep -q 'No error found' $(MODEL_DIR)/$(1).log; then \
	  echo "PASS model $(1) in $$$$(( $$$$(date +%s) - start )) s: $$$$(grep -E '[0-9]+ states' $(MODEL_DIR)/$(1).log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	else \
	  echo "FAIL model $(1) (log $(MODEL_DIR)/$(1).log)"; \
	  grep -E -A 3 'error trace for|violated|not hit|error:' $(MODEL_DIR)/$(1).log | head -n 20; \
	  exit 1; \
	fi
endef
$(foreach m,$(MODELS),$(eval $(call MODEL_RULES,$(m))))
