BENCHES += switch_out
switch_out_TOP := wk_switch_out_tb
switch_out_F := dv/switch_out/switch_out.f
switch_out_TESTS := random mps_discard discard pool_dbe ledger contain host_order scrub reset \
  contain_traffic kill
switch_out_SEED := 1
switch_out_VFLAGS :=
