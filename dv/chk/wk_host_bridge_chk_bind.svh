bind wk_host_bridge wk_host_bridge_chk u_chk (.*);
