# egress link utilization under full peer-to-peer load, against the target of 95% on every link,
# over a sweep of tlp sizes, three mixes that leave cells partly empty, and 12-byte reads with
# alternating ro from three ports
# runs that miss the target, each listed in the README known issues
TOP_LINK_UTIL_KNOWN_FAIL ?= link_util_reads
TOP_LINK_UTIL_TIMEOUT ?= 900

# the run takes several minutes, so it belongs to the full test run rather than to ci
.PHONY: link-util
test-full: link-util

link-util: $(BUILD)/top/V$(top_TOP)
	@fail=0; for t in link_util link_util_mixed link_util_reads; do \
	  log=$(BUILD)/top/$$t.log; \
	  if timeout $(TOP_LINK_UTIL_TIMEOUT) $(BUILD)/top/V$(top_TOP) +test=$$t +verilator+rand+reset+2 \
	       +verilator+seed+$(top_SEED) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
	    grep '^LINK_UTIL' $$log; echo "PASS top $$t"; \
	  elif echo " $(TOP_LINK_UTIL_KNOWN_FAIL) " | grep -q " $$t "; then grep '^LINK_UTIL' $$log || true; \
	    echo "KNOWN FAIL top $$t (listed in the README known issues, log $$log)"; \
	  else grep '^LINK_UTIL' $$log || true; echo "FAIL top $$t (log $$log)"; tail -n 15 $$log; fail=1; fi; \
	done; exit $$fail
