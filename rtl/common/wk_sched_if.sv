interface wk_sched_if;
  import wk_pkg::*;

  // one input's row toward the scheduler, with the second cell a grant may take
  logic     [NUM_PORTS-1:0][WEIGHT_W-1:0] weight;
  wk_need_t [NUM_PORTS-1:0]               need;
  wk_need_t [NUM_PORTS-1:0]               need_second;

  // grant for the next timeslot
  logic                                   grant_valid;
  logic     [   PORT_W-1:0]               grant_out;
  logic                                   grant_two;
  logic     [  PHASE_W-1:0]               phase;

  modport voq(output weight, need, need_second, input grant_valid, grant_out, grant_two, phase);
  modport sched(input weight, need, need_second, output grant_valid, grant_out, grant_two, phase);
endinterface
