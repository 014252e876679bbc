interface wk_blk_stat_if;
  import wk_reg_pkg::*;

  // scheduler, added into the counters in the cycle they are presented
  logic                          timeslot;
  logic [     SCHED_GRANT_W-1:0] grants;
  logic [SCHED_WEIGHT_SUM_W-1:0] weight_sum;
  logic [     SCHED_GRANT_W-1:0] revoked;
  logic [     SCHED_CLAIM_W-1:0] claims;

  // host port, one-cycle pulses, and discards added in the cycle they are presented
  logic [    HOST_DISCARD_W-1:0] host_discard;
  logic                          host_timeout;
  logic                          host_write_error;
  logic [    HOST_DISCARD_W-1:0] host_uncorr;
  logic [      HOST_STALE_W-1:0] host_stale;

  // peer table entries aged out in the cycle, and one of them for the log
  logic [       PEER_AGED_W-1:0] peer_aged;
  logic [                   2:0] peer_aged_port;
  logic [                  15:0] peer_aged_requester;
  logic [                   7:0] peer_aged_tag;

  modport src(
      output timeslot, grants, weight_sum, revoked, claims, host_discard, host_timeout,
      host_write_error, host_uncorr, host_stale, peer_aged, peer_aged_port, peer_aged_requester, peer_aged_tag
  );
  modport cfg(
      input timeslot, grants, weight_sum, revoked, claims, host_discard, host_timeout,
      host_write_error, host_uncorr, host_stale, peer_aged, peer_aged_port, peer_aged_requester, peer_aged_tag
  );
endinterface
