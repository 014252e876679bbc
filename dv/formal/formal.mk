# proofs as unit or unit/task, each run by sby from the repository root
FORMAL_PROOFS := fifo/depth4 fifo/depth2 tmr_reg peer_table
SBY ?= sby
# wall-clock limit of one proof in seconds, above the time bound that each sby file sets
FORMAL_TIMEOUT ?= 300

.PHONY: formal $(addprefix formal-,$(subst /,-,$(FORMAL_PROOFS)))

formal: $(addprefix formal-,$(subst /,-,$(FORMAL_PROOFS)))
	@echo "all proofs passed: $(FORMAL_PROOFS)"

define FORMAL_RULES
formal-$(subst /,-,$(1)):
	@mkdir -p $(BUILD)/formal
	@name=$(subst /,-,$(1)); dir=$(BUILD)/formal/$$$$name; rm -rf $$$$dir; start=$$$$(date +%s); \
	if timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$$$dir dv/formal/$(word 1,$(subst /, ,$(1)))/$(word 1,$(subst /, ,$(1))).sby \
	     $(word 2,$(subst /, ,$(1))) > $(BUILD)/formal/$$$$name.log 2>&1 && grep -q '^PASS' $$$$dir/status; then \
	  echo "PASS formal $(1) in $$$$(( $$$$(date +%s) - start )) s"; \
	else \
	  echo "FAIL formal $(1) after $$$$(( $$$$(date +%s) - start )) s (log $(BUILD)/formal/$$$$name.log)"; \
	  grep -E 'failed|DONE|ERROR|TIMEOUT' $(BUILD)/formal/$$$$name.log | tail -n 10; exit 1; \
	fi
endef
$(foreach p,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULES,$(p))))
