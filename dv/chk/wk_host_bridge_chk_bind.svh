bind wk_host_bridge wk_host_bridge_chk u_chk (.*);
bind wk_host_dmard wk_host_bridge_chk_dma u_chk (.*);
bind wk_host_mgr wk_host_bridge_chk_np u_chk (.*);
bind wk_host_rdctl wk_host_bridge_chk_rd u_chk (.*);
