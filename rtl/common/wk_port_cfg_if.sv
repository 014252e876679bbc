interface wk_port_cfg_if;
  import wk_pkg::*;

  // type 1 header windows and bus range
  logic      [      31:20] mem_base;
  logic      [      31:20] mem_limit;
  logic      [      63:20] pref_base;
  logic      [      63:20] pref_limit;
  logic      [        7:0] sec_bus;
  logic      [        7:0] sub_bus;
  logic                    mem_enable;
  logic                    bus_master;
  logic                    hot_reset;

  // pci express capability controls
  wk_mps_e                 mps;
  logic                    rcb_128;
  logic                    ido_req_en;
  logic                    ido_cpl_en;
  logic                    link_disable;
  logic                    retrain;

  // vendor error capability controls
  // containment takes these through its own status interface
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_ERR-1:0] err_mask;
  logic      [NUM_ERR-1:0] err_contain_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // status back to the configuration space
  logic                    link_up;
  logic                    dl_active;
  wk_rate_e                rate;
  wk_width_e               width;
  // link training is not shown in link status, because the physical layer reports no training state
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    training;
  /* verilator lint_on UNUSEDSIGNAL */

  modport cfg(
      output mem_base, mem_limit, pref_base, pref_limit, sec_bus, sub_bus, mem_enable,
      bus_master, hot_reset, mps, rcb_128, ido_req_en, ido_cpl_en, link_disable, retrain,
      err_mask, err_contain_en,
      input link_up, dl_active, rate, width, training
  );
  modport port(
      input mem_base, mem_limit, pref_base, pref_limit, sec_bus, sub_bus, mem_enable,
      bus_master, hot_reset, mps, rcb_128, ido_req_en, ido_cpl_en, link_disable, retrain,
      err_mask, err_contain_en,
      output link_up, dl_active, rate, width, training
  );
  modport route(
      input mem_base, mem_limit, pref_base, pref_limit, sec_bus, sub_bus, mem_enable,
      bus_master, mps, rcb_128, ido_req_en, ido_cpl_en
  );
endinterface
