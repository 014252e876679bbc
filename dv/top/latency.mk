# idle latency of one 64-byte posted write between two root ports, against the target of 48 cycles
# set to yes while the target is missed, with a line in the README known issues
TOP_LATENCY_KNOWN_FAIL ?= no

.PHONY: latency
test: latency

latency: $(BUILD)/top/V$(top_TOP)
	@log=$(BUILD)/top/latency.log; \
	if timeout $(top_TIMEOUT) $(BUILD)/top/V$(top_TOP) +test=latency +verilator+rand+reset+2 \
	     +verilator+seed+$(top_SEED) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
	  grep '^LATENCY' $$log; echo "PASS top latency"; \
	elif [ "$(TOP_LATENCY_KNOWN_FAIL)" = yes ]; then grep '^LATENCY' $$log || true; \
	  echo "KNOWN FAIL top latency (listed in the README known issues, log $$log)"; \
	else grep '^LATENCY' $$log || true; echo "FAIL top latency (log $$log)"; tail -n 15 $$log; exit 1; fi
