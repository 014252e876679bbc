BENCHES += sched
sched_TOP := wk_sched_tb
sched_F := dv/sched/sched.f
sched_TESTS := stale_regrant single_input single_edge zero_weights ties revalidate reservation random lfsr_reseed perm_uniform reset_mid \
  two_cell_tlp two_cell_next two_cell_stays two_cell_weights two_cell_mix full_tie zero_input heavier_request \
  emptied_edge saturation
sched_SEED := 1
sched_VFLAGS :=

# 100,000-timeslot runs at 0.9 load, then the maximum-weight-matching check
SCHED_PERF_RUNS := uniform diagonal
SCHED_PERF_SLOTS ?= 100000
# scheduler variants of dv/model/sched_model.py replayed on the same arrivals,
# for example SCHED_PERF_VARIANTS="uniform wk_sched" SCHED_PERF_VARIANT_SLOTS=20000, replayed
# SCHED_PERF_JOBS at a time
SCHED_PERF_VARIANTS ?=
SCHED_PERF_VARIANT_SLOTS ?=
SCHED_PERF_JOBS ?= 1
# the one miss that the README known issues list, exactly as the model prints it; any other
# miss, or this one at another figure, fails
SCHED_PERF_KNOWN_MISS ?= perf_uniform: matched weight 0.8785 of the maximum

.PHONY: sched-perf
test: sched-perf

sched-perf: $(BUILD)/sched/V$(sched_TOP)
	@for run in $(SCHED_PERF_RUNS); do \
	  log=$(BUILD)/sched/perf_$$run.log; \
	  if timeout 600 $(BUILD)/sched/V$(sched_TOP) +test=perf_$$run +slots=$(SCHED_PERF_SLOTS) \
	       +record=$(BUILD)/sched/perf_$$run.txt +verilator+rand+reset+2 +verilator+seed+$(sched_SEED) \
	       > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then echo "PASS sched perf_$$run"; \
	  else echo "FAIL sched perf_$$run (log $$log)"; tail -n 15 $$log; exit 1; fi; \
	done
	@for run in $(SCHED_PERF_RUNS); do \
	  log=$(BUILD)/sched/perf_$${run}_two.log; \
	  if timeout 600 $(BUILD)/sched/V$(sched_TOP) +test=perf_$$run +two +slots=$(SCHED_PERF_SLOTS) \
	       +verilator+rand+reset+2 +verilator+seed+$(sched_SEED) > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then \
	    echo "two-cell grants, $$run: $$(grep -h '^timeslots\|^two-cell' $$log | paste -sd, -)"; \
	  else echo "FAIL sched perf_$$run with two-cell grants (log $$log)"; tail -n 15 $$log; exit 1; fi; \
	done
	@set +e; $(PYTHON) dv/model/sched_model.py \
	  $(foreach run,$(SCHED_PERF_RUNS),$(BUILD)/sched/perf_$(run).txt) --slots $(SCHED_PERF_SLOTS) \
	  $(if $(SCHED_PERF_VARIANT_SLOTS),--variant-slots $(SCHED_PERF_VARIANT_SLOTS)) \
	  $(if $(SCHED_PERF_VARIANTS),--variants $(SCHED_PERF_VARIANTS) --jobs $(SCHED_PERF_JOBS)) \
	  $(if $(SCHED_PERF_KNOWN_MISS),--known-miss "$(SCHED_PERF_KNOWN_MISS)") \
	  | tee $(BUILD)/sched/perf_model.log; status=$${PIPESTATUS[0]}; set -e; \
	if [ $$status -eq 0 ] && grep -q '^known miss: ' $(BUILD)/sched/perf_model.log; then \
	  echo "KNOWN FAIL sched-perf (only the miss listed in the README known issues, log $(BUILD)/sched/perf_model.log)"; \
	elif [ $$status -eq 0 ]; then echo "PASS sched-perf"; \
	else echo "FAIL sched-perf"; exit 1; fi
