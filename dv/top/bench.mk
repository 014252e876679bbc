BENCHES += top
top_TOP := wk_rc_tb
top_F := dv/top/top.f
top_TESTS := reset_first_access smoke enumerate cpu_mem cpu_cfg dma peer reset_mid_traffic \
  link_down_mid hot_reset retrain_width link_faults timeout contain_uncorr contain_peer_table \
  contain_host_read ordering packed_relaxation mps_change mps_split_credits continuation_credits \
  claim_starvation credit_stall host_read_stall host_arbitration cpu_read_buffer fixed_wrap \
  intx_msg link_util link_util_mixed random_all scrub_pass
top_SEED := 1
# the block does not carry traffic end to end yet, so a failing test is cut after thirty seconds
top_TIMEOUT := 30
# every test but the reset test fails until then, each listed in the README known issues
top_KNOWN_FAIL := cpu_mem cpu_cfg dma reset_mid_traffic \
  link_down_mid hot_reset retrain_width link_faults timeout contain_uncorr contain_peer_table \
  contain_host_read ordering packed_relaxation mps_change mps_split_credits continuation_credits \
  claim_starvation credit_stall host_read_stall host_arbitration cpu_read_buffer fixed_wrap \
  link_util link_util_mixed random_all scrub_pass
# these waivers cover the whole bench build, while make lint still checks the rtl without them:
# the bench packages hold several classes each, which verilator takes for a file naming fault,
# verilator does not follow class members through handles, so it calls them unused or undriven,
# and the bench models update their own state with blocking assignments in clocked processes
top_VFLAGS := -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNDRIVEN -Wno-BLKSEQ

include dv/top/latency.mk
