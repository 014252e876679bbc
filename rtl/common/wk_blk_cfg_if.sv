interface wk_blk_cfg_if;
  import wk_pkg::*;

  localparam int TIMEOUT_W = 24;
  localparam int PRESCALE_W = 16;
  localparam int STALL_W = 16;

  // completion timeout in prescaled ticks
  logic [PRESCALE_W-1:0] prescale;
  logic [ TIMEOUT_W-1:0] cpl_timeout;

  // credit wait before a claim, and before a credit stall error, in timeslots
  logic [   STALL_W-1:0] claim_wait;
  logic [   STALL_W-1:0] stall_limit;

  logic                  scrub_enable;

  // age in ticks at which a forwarded peer request leaves its table unanswered
  logic [PEER_AGE_W-1:0] peer_age_limit;

  modport cfg(output prescale, cpl_timeout, claim_wait, stall_limit, scrub_enable, peer_age_limit);
  modport unit(input prescale, cpl_timeout, claim_wait, stall_limit, scrub_enable, peer_age_limit);
endinterface
