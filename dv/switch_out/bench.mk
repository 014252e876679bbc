BENCHES += switch_out
switch_out_TOP := wk_switch_out_tb
switch_out_F := dv/switch_out/switch_out.f
switch_out_TESTS := random mps_discard discard pool_dbe ledger contain host_order scrub reset \
  contain_traffic kill two_cell two_cell_contain two_cell_ledger \
  host_quota short_cells link_down contain_stalled pool_dbe_second \
  contain_forced pool_dbe_scrub pool_dbe_scrub_packed pool_dbe_scrub_free pool_dbe_scrub_partial \
  pool_dbe_fifo pool_dbe_scrub_race pool_dbe_scrub_other pool_dbe_scrub_tail
switch_out_SEED := 1
# the bench's test tasks compile faster in smaller functions, and unoptimized, because one of its
# generated files takes the compiler over ten minutes at -O1 (the last -CFLAGS option wins)
switch_out_VFLAGS := --output-split-cfuncs 1000 -CFLAGS -O0
