interface wk_reasm_ledger_if;
  import wk_pkg::*;

  // a unit of cells from one input completed, kept or dropped
  logic                          unit_valid;
  logic      [       PORT_W-1:0] unit_src;
  logic                          unit_drop;

  // return every reservation still held for one input
  logic                          purge_valid;
  logic      [       PORT_W-1:0] purge_src;
  logic                          purge_busy;

  // return every reservation of the port
  logic                          clear;

  // a released unit has left the pool
  logic                          left_valid;
  wk_class_e                     left_cls;

  // credits of a killed tlp in a kept unit, given back from consumed
  logic                          refund_valid;
  wk_class_e                     refund_cls;
  logic      [ HDR_CREDIT_W-1:0] refund_hdr;
  logic      [DATA_CREDIT_W-1:0] refund_data;

  modport reasm(
      output unit_valid, unit_src, unit_drop, purge_valid, purge_src, clear, left_valid, left_cls,
      output refund_valid, refund_cls, refund_hdr, refund_data,
      input purge_busy
  );
  modport ledger(
      input unit_valid, unit_src, unit_drop, purge_valid, purge_src, clear, left_valid, left_cls,
      input refund_valid, refund_cls, refund_hdr, refund_data,
      output purge_busy
  );
endinterface
