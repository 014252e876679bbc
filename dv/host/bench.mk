BENCHES += host
host_TOP := wk_host_tb
host_F := dv/host/host.f
host_TESTS := wr_split wr_blocked b_timing b_order rd_order rd_buffer rd_many fixed_wrap decerr cfg timeout in_write in_read in_read_whole in_error in_ar_stall reset \
  in_reorder r_stall msi in_ar_lag in_ar_many rd_many_large in_interleave in_stale_contain in_stale_reset in_stale_random in_dma_pattern in_error_one in_read_pass in_stale_wrap \
  in_stale_held rd_ring rd_digest in_digest contain_late_tag in_error_port init_ready
host_SEED := 1
host_VFLAGS :=
