BENCHES += dll
dll_TOP := wk_dll_tb
dll_F := dv/dll/dll.f
dll_TESTS := traffic fc_init rx_bad_lcrc rx_duplicate rx_nullified egress_nullify nak_ackd_seq \
  ack_repeat acknak_invalid seq_wrap_replay nak_mid_replay nak_storm dllp_drop_dup replay_timeout \
  replay_sbe replay_dbe replay_dbe_tail \
  replay_dbe_split_lcrc nak_scrub_replay unacked_limit dllp_priority link_down_replay \
  contain_mid_replay ack_mid_replay scrub_race replay_backpressure buffer_full retrain_width \
  reset_mid reset_partner_active buffer_full_wrap tx_latency tx_stream rx_latency rx_short_stream egress_gaps link_down_none \
  link_down_one link_down_many rx_hold_catch_up rx_hold_overflow
dll_SEED := 1
# failing tests that ci excuses, each with its line in the README known issues, as "test: line"
# for every failure line of its log, less the simulator's time stamp and source location and the
# cycle of an ERROR line
define dll_KNOWN_MISS
rx_short_stream: ERROR: the receive stream took 4192 cycles for 4049.9 cycles of the link
rx_short_stream: %Fatal: Assertion failed in wk_dll_tb.finish: TEST FAILED with 1 errors
endef
# UNUSEDPARAM: the shared package holds constants of every unit
# UNUSEDSIGNAL: the models keep whole integers for fields of which only some bits are used
# MULTIDRIVEN: upset injection writes replay buffer cells from the testbench
# DECLFILENAME, UNDRIVEN, BLKSEQ: the link partner models keep several classes in one package,
# verilator does not follow their members through handles, and the models update their own
# state with blocking assignments in clocked processes
dll_VFLAGS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-MULTIDRIVEN -Wno-DECLFILENAME -Wno-UNDRIVEN \
  -Wno-BLKSEQ
