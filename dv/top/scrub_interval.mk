# longest time between scrub visits of a word, per memory kind, under full traffic, against the
# target of 2^20 cycles, from the top test scrub_pass
# set to yes while the run fails, with a line in the README known issues
TOP_SCRUB_KNOWN_FAIL ?= no
TOP_SCRUB_TIMEOUT ?= 5400

# the run simulates over a million cycles of traffic, so it belongs to the full test run
.PHONY: scrub-interval
test-full: scrub-interval

scrub-interval: $(BUILD)/top/V$(top_TOP)
	@log=$(BUILD)/top/scrub_pass.log; \
	if timeout $(TOP_SCRUB_TIMEOUT) $(BUILD)/top/V$(top_TOP) +test=scrub_pass +verilator+rand+reset+2 \
	     +verilator+seed+$(top_SEED) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
	  grep '^SCRUB_INTERVAL' $$log; echo "PASS top scrub_pass"; \
	elif [ "$(TOP_SCRUB_KNOWN_FAIL)" = yes ]; then grep '^SCRUB_INTERVAL' $$log || true; \
	  echo "KNOWN FAIL top scrub_pass (listed in the README known issues, log $$log)"; \
	else grep '^SCRUB_INTERVAL' $$log || true; echo "FAIL top scrub_pass (log $$log)"; \
	  tail -n 15 $$log; exit 1; fi
