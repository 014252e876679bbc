interface wk_replay_drop_if;
  import wk_pkg::*;

  // unacknowledged tlps of one root port dropped together at link down
  logic             valid;
  logic [SEQ_W-1:0] count;

  modport src(output valid, count);
  modport dst(input valid, count);
endinterface
