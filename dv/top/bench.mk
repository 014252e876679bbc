BENCHES += top
top_TOP := wk_rc_tb
top_F := dv/top/top.f
top_TESTS := reset_first_access smoke enumerate cpu_mem cpu_cfg dma peer reset_mid_traffic \
  link_down_mid hot_reset link_disable_mid retrain_width link_faults timeout timeout_cfg_credits \
  timeout_departure timeout_race timer_upset_expiry contain_uncorr contain_half_xbar \
  contain_peer_table contain_peer_sent contain_peer_released contain_peer_half contain_cpl_held \
  contain_cpl_race peer_table_full contain_host_read ordering packed_relaxation mps_change \
  mps_split_credits continuation_credits claim_starvation credit_stall host_read_stall \
  host_r_stall host_arbitration host_quota cpu_read_buffer fixed_wrap intx_msg seq_wrap_replay \
  nak_scrub_replay upset_tmr ecc_single ecc_double random_all peer_age \
  contain_two_held contain_link_down_egress dma_read_interleave dma_stale_link_down \
  dma_stale_contain claim_many_inputs ecc_dma_buffer ecc_scrub_host_queue ecc_pool_scrub_one \
  scrub_dbe_once contain_split_held replay_discard_link_down replay_discard_contain init_scrub \
  reset_block_kept reset_port_kept reset_blocked_write random_faults peer_requester_reset \
  cpu_read_records cpl_digest contain_late_tag init_axi_quiet dma_read_ca_error \
  split_link_rate ur_credit_return peer_cpl_blocked_requester reset_block_links_up \
  split_cpl_stream_link_rate \
  peer_ur_partial ur_ido_enable split_cut_short err_fatal_32h split_stream_link_rate \
  hold_dllp_split_writes hold_cpl_split_writes hold_overflow_split_writes
# ci runs every top test that has passed, the two longest first
top_CI_TESTS := init_scrub scrub_dbe_once reset_first_access smoke enumerate cpu_cfg peer intx_msg link_faults \
  continuation_credits ordering mps_split_credits cpu_mem timeout_race packed_relaxation \
  claim_starvation timer_upset_expiry retrain_width contain_peer_table \
  contain_peer_sent contain_cpl_held reset_mid_traffic dma fixed_wrap random_all \
  seq_wrap_replay nak_scrub_replay dma_read_interleave upset_tmr credit_stall \
  timeout_cfg_credits timeout contain_host_read timeout_departure contain_peer_released \
  contain_cpl_race contain_peer_half contain_two_held contain_link_down_egress peer_age \
  mps_change host_read_stall host_r_stall host_arbitration dma_stale_link_down \
  dma_stale_contain ecc_single peer_table_full claim_many_inputs link_down_mid link_disable_mid \
  contain_uncorr host_quota contain_half_xbar ecc_scrub_host_queue hot_reset \
  cpu_read_buffer ecc_dma_buffer ecc_double ecc_pool_scrub_one reset_blocked_write \
  contain_split_held replay_discard_link_down replay_discard_contain reset_block_kept reset_port_kept \
  random_faults peer_requester_reset split_link_rate ur_credit_return reset_block_links_up \
  split_cpl_stream_link_rate \
  peer_ur_partial ur_ido_enable split_cut_short err_fatal_32h cpu_read_records cpl_digest \
  contain_late_tag init_axi_quiet dma_read_ca_error peer_cpl_blocked_requester split_stream_link_rate \
  hold_dllp_split_writes hold_cpl_split_writes hold_overflow_split_writes
top_SEED := 1
# the block simulates at about a thousand cycles a second, and a main-path test runs for tens of
# thousands of cycles after its setup
top_TIMEOUT := 900
# the upset and scrubbing tests run for up to about a million cycles
top_LONG_TESTS := nak_scrub_replay upset_tmr ecc_single ecc_double scrub_pass scrub_dbe_once init_scrub
top_LONG_TIMEOUT := 10800
# failing tests that ci excuses, each with its line in the README known issues, as "test: line"
# for every failure line of its log, less the simulator's time stamp and source location and the
# cycle of an ERROR line
define top_KNOWN_MISS
host_arbitration: ERROR: cpu round trip 5 took 6020 cycles under dma read load
host_arbitration: ERROR: cpu round trip 8 took 6008 cycles under dma read load
host_arbitration: %Fatal: Assertion failed in wk_rc_util_pkg.wk_rc_util.finish_test: TEST FAILED with 2 errors
endef
# these waivers cover the whole bench build, while make lint still checks the rtl without them:
# the bench packages hold several classes each, which verilator takes for a file naming fault,
# verilator does not follow class members through handles, so it calls them unused or undriven,
# the bench models update their own state with blocking assignments in clocked processes,
# and upset injection writes rtl state from the testbench
top_VFLAGS := -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNDRIVEN -Wno-BLKSEQ -Wno-MULTIDRIVEN
# Generated functions are split at 2000 statements, because the compiler takes about three
# times as long on the unsplit ones of up to 19,000 lines.
top_VFLAGS += --output-split-cfuncs 2000
# The evaluation code is compiled at -O1, which simulates about four times as fast as -O0, and
# the constructors and initial code, which run once, at -O0 to keep the build short.
top_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

include dv/top/latency.mk
include dv/top/link_util.mk
include dv/top/scrub_interval.mk
