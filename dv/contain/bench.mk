BENCHES += contain
contain_TOP := wk_contain_tb
contain_F := dv/contain/contain.f
contain_TESTS := sequence mask_enable tmr_upset release link_down_flush hot_reset_flush two_ports \
  bound_steps two_ports_stuck credit_stall_contain contain_during_flush discard_counts reset_mid \
  replay_drop
contain_SEED := 1
# UNUSEDSIGNAL, UNUSEDPARAM: the bench reads a few fields of the shared packages and interfaces
# BLKSEQ: the stand-in units and the model are updated with blocking assignments at the clock edge
# MULTIDRIVEN: upsets are written into single tmr copies by hierarchical reference
# MULTIDRIVENPROC: the model object is updated by the stand-in units and the monitor alike
# DECLFILENAME: the error model class lives in its package file
# WIDTHEXPAND, WIDTHTRUNC: the check helpers take fields of any width as 64-bit values
contain_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-MULTIDRIVEN -Wno-MULTIDRIVENPROC -Wno-DECLFILENAME \
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC
