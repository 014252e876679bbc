BENCHES += peer_table
peer_table_TOP := wk_peer_table_tb
peer_table_F := dv/peer_table/peer_table.f
peer_table_TESTS := fill age answer random reset long_cut orphan_answer orphan_enter orphan_complete \
  orphan_age orphan_random drop_free partial_read answer_ido \
  flush_free
peer_table_SEED := 1
# UNUSEDSIGNAL, UNUSEDPARAM: the bench reads a few fields of the shared packages and interfaces
# BLKSEQ: the drivers and the model use blocking assignments at the clock edge
# WIDTHEXPAND, WIDTHTRUNC: the model works in ints
# DECLFILENAME: the model class lives in its package file
peer_table_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  -Wno-DECLFILENAME
