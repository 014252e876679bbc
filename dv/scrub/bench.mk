BENCHES += scrub
scrub_TOP := wk_scrub_tb
scrub_F := dv/scrub/scrub.f
scrub_TESTS := pacing pass_count ecc_count ecc_last upset_log reset_mid same_ram_events \
  functional_address
scrub_SEED := 1
# UNUSEDSIGNAL, UNUSEDPARAM: the bench reads a few fields of the shared packages and interfaces
# BLKSEQ: the stand-in memories and the monitor use blocking assignments at the clock edge
# WIDTHEXPAND, WIDTHTRUNC: the check helpers take fields of any width as 64-bit values
scrub_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC
