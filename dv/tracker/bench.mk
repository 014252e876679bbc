BENCHES += tracker
tracker_TOP := wk_tracker_tb
tracker_F := dv/tracker/tracker.f
tracker_TESTS := cpl_timeout_same_cycle cpl_timeout_adjacent timer_upset_expiry stamp_upset \
  tag_state_upset late_cpl_reuse all_tags_busy multi_cpl mismatch_checks contain_ends_port \
  timeout_bound reset_mid random sweep_idle alloc_back_to_back depart_expiry_same_cycle \
  depart_then_timeout queued_wrap purge_queued \
  empty_frees_queued drop_after_tags
tracker_SEED := 1
# UNDRIVEN, UNUSEDSIGNAL, UNUSEDPARAM: the bench drives only the interface signals the unit
#   reads and uses few of the package constants
# BLKSEQ: the monitor updates its model with blocking assignments at the clock edge
# MULTIDRIVEN: upsets are written into single tmr copies by hierarchical reference
# DECLFILENAME: the reference model class lives in its package file
tracker_VFLAGS := -Wno-UNDRIVEN -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-MULTIDRIVEN \
  -Wno-DECLFILENAME
