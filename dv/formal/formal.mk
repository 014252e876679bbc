# proofs as unit or unit/task, each run by sby from the repository root
FORMAL_PROOFS := fifo/depth4 fifo/depth2 tmr_reg peer_table sched_grant cpl_tracker voq_free order/np \
  order/cpl contain_seq/bounds contain_seq/turns
# proofs that fail or do not finish, each listed in the README known issues
FORMAL_KNOWN_FAIL :=
SBY ?= sby
# wall-clock limit of one proof in seconds, above the time bound that each sby file sets
FORMAL_TIMEOUT ?= 420

.PHONY: formal $(addprefix formal-,$(subst /,-,$(FORMAL_PROOFS)))

formal: $(addprefix formal-,$(subst /,-,$(FORMAL_PROOFS)))
	@echo "formal done: $(FORMAL_PROOFS)"

# A proof passes only when sby reports PASS. A failure, an undecided result
# and a time-out all fail, unless the proof is a listed known failure.
# sby runs outside make's job server: as a client of it, sby waits at exit for
# a job slot that it asked for while another job of make -j2 holds the only
# free one, so a finished proof ran into the time-out.
define FORMAL_RULES
formal-$(subst /,-,$(1)):
	@mkdir -p $(BUILD)/formal
	@name=$(subst /,-,$(1)); dir=$(BUILD)/formal/$$$$name; rm -rf $$$$dir; start=$$$$(date +%s); \
	if timeout $(FORMAL_TIMEOUT) env -u MAKEFLAGS $(SBY) -f -d $$$$dir dv/formal/$(word 1,$(subst /, ,$(1)))/$(word 1,$(subst /, ,$(1))).sby \
	     $(word 2,$(subst /, ,$(1))) > $(BUILD)/formal/$$$$name.log 2>&1 && grep -q '^PASS' $$$$dir/status; then \
	  echo "PASS formal $(1) in $$$$(( $$$$(date +%s) - start )) s"; \
	elif echo " $(FORMAL_KNOWN_FAIL) " | grep -q " $(1) "; then \
	  echo "KNOWN FAIL formal $(1) (listed in the README known issues, log $(BUILD)/formal/$$$$name.log)"; \
	else \
	  echo "FAIL formal $(1) after $$$$(( $$$$(date +%s) - start )) s (log $(BUILD)/formal/$$$$name.log)"; \
	  grep -E 'failed|DONE|ERROR|TIMEOUT' $(BUILD)/formal/$$$$name.log | tail -n 10; exit 1; \
	fi
endef
$(foreach p,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULES,$(p))))
