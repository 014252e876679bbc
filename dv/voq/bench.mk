BENCHES += voq
voq_TOP := wk_voq_tb
voq_F := dv/voq/voq.f
voq_TESTS := basic pack_rules pack_relaxation posted_pass_np ido_ro_pass continuation_credits \
  claim claim_until_grant credit_stall head_split split_write split_completion split_digest split_credit_burst \
  split_align_link split_align_beat split_follow_link split_follow_beat split_cut_replay \
  split_stream_link split_stream_sweep hold_dllp_split hold_short_split hold_split_sweep \
  flush_ur reinit reinit_grant reject_release dbe_uerr host_admit_rate credit_return_idle mps_change \
  throughput scrub reset_mid random depart_kill two_cell_throughput two_cell_continuation \
  two_cell_flush two_cell_random two_cell_dbe two_cell_next_throughput two_cell_next_credits \
  two_cell_next_order two_cell_next_posted two_cell_pack_random host_reinit_link \
  host_reinit_desc host_reinit_free host_scrub_link host_scrub_desc host_scrub_free \
  two_cell_host_reinit dbe_bank0_beats dbe_bank1_beats \
  flush_stress flush_mid_cell ur_return ur_return_discard ur_return_many ur_ido cpl_report \
  link_rate_12_byte link_rate_16_byte one_beat_fresh_cells one_beat_then_two
voq_SEED := 1
# failing tests that ci excuses, each with its line in the README known issues, as "test: line"
# for every failure line of its log, less the simulator's time stamp and source location and the
# cycle of an ERROR line
define voq_KNOWN_MISS
link_rate_12_byte: ERROR input 3: beat 0 of serial 1236 lost
link_rate_12_byte: %Error: Assertion failed in wk_voq_tb.h.dut.u_write.u_split_chk.g_skid.a_skid_takes_every_beat: beat offered while the skid queue is full
endef
# the unrolled sub-queue logic of two stores compiles faster in smaller functions
voq_VFLAGS := --output-split-cfuncs 2000
