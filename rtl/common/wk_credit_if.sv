interface wk_credit_if;
  import wk_pkg::*;

  // one output's state, broadcast to every input
  wk_credit_t [NUM_CLASSES-1:0]                avail;
  logic                                        pool_ok;
  logic                                        pool_two;
  logic                                        blocked;
  logic                                        held;
  wk_mps_e                                     mps;

  // non-posted credit offered to root-port inputs, within the free entries of the peer table
  wk_credit_t                                  peer_np;
  logic       [NUM_CLASSES-1:0]                claim_valid;
  logic       [NUM_CLASSES-1:0][   PORT_W-1:0] claim_src;

  // claims raised by heads blocked on credits, one bit per input
  logic       [NUM_CLASSES-1:0][NUM_PORTS-1:0] claim_req;

  // reservation of a grant, one need per cell, the second valid when it moves two
  logic                                        rsv_valid;
  logic       [     PORT_W-1:0]                rsv_src;
  wk_need_t                                    rsv_need;
  wk_need_t                                    rsv_need_second;

  modport ledger(
      output avail, mps, claim_valid, claim_src,
      input claim_req, rsv_valid, rsv_src, rsv_need, rsv_need_second
  );
  modport pool(output pool_ok, pool_two, input rsv_valid, rsv_src, rsv_need_second);
  modport port_state(output blocked, held);
  modport peer(output peer_np);
  modport input_side(
      input avail, peer_np, pool_ok, pool_two, blocked, held, mps, claim_valid, claim_src,
      output claim_req
  );
  modport sched(
      input avail, peer_np, pool_ok, pool_two, blocked, held,
      output rsv_valid, rsv_src, rsv_need, rsv_need_second
  );
endinterface
