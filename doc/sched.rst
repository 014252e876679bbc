Crossbar scheduler
==================

``wk_sched`` computes one crossbar matching per timeslot for the nine inputs
and nine outputs of the cell switch. It implements FSA-M as described in "A new
approach for scheduling in cell-based routers" (Baklavas and Roumeliotis,
section 3) with N = 9, I = 4 iterations and f = 1/2. The previous timeslot's
matching is kept, a random matching is built from four permutations whose
heaviest edges are retained, the two are merged cycle by cycle, and the rest is
filled to a maximal matching over non-zero weights. Each matching takes two
timeslots (stages A and B), and a new one starts every timeslot.

The weight of VOQ (i, j) is its count of cells not yet granted, as driven by
input i on ``wk_sched_if.weight[j]``. The input forces it to zero when the VOQ
has no eligible head with credits, output j has no free reassembly cell, or
either port is blocked.

Ports
-----

===================== ========= ================================================
Port                  Direction Use
===================== ========= ================================================
``clk``               in        core clock
``rst_n``             in        synchronous reset, active low
``voq[9]``            modport   ``wk_sched_if.sched``, one per input: weight,
                                need and need_second in, grant, grant_two and
                                phase out
``credit[9]``         modport   ``wk_credit_if.sched``, one per output: avail,
                                pool_ok, pool_two and blocked in, reservation
                                out
``xbar``              modport   ``wk_xbar_cfg_if.sched``: sel_valid and sel_src
                                per output
``grant_count``       out       number of grants asserted in this cycle (0 to 9)
===================== ========= ================================================

Timeslot phase
--------------

The scheduler owns the 2-bit phase counter and broadcasts it on every
``wk_sched_if.phase``. The counter is 0 in the first cycle after reset and
advances by one every cycle. Phases 0 to 3 form one timeslot, and the stages
below are named after the phase in which they run (A0 and B0 run in phase 0).

Pipeline
--------

Stage A of matching n runs in timeslot n and stage B in timeslot n + 1. The
grants of matching n are registered at the end of B3 and asserted in phase 0
of timeslot n + 2. Every cycle holds at most one LFSR step, one comparison or
one carry-propagate sum of 16 bits or less, which is the budget for 384 MHz at
the ASAP7 slow corner without a multicycle path.

===== ===================================================== ==========================
Cycle Logic                                                 Registers written
===== ===================================================== ==========================
A0    9:1 select of each input's edge weight under each     edge weights, non-zero
      of the four permutations, 36 10-bit comparisons       flags, heavier-than bits,
      per permutation                                       permutations, marks cleared
A1    iteration 1 keep test (live mask, carry-save tree     marks, random matching
      of 18 terms, one 15-bit add, sign)
A2    iteration 2 keep test, and the one-hot product of     marks, random matching,
      permutations 3 and 4 for A3                           product of 3 and 4
A3    iteration 3 keep test, then iteration 4 live test     random matching M(t)
      through the precomputed product (three gate levels)
B0    stage B weights (one 10-bit decrement each),          weights, non-zero flags,
      completion of M(t) (rank by a 4-bit count and         cycle membership, edge
      compare), union step and three boolean squarings,     differences, copy of M(t)
      per-input edge difference (select, 3:2, 12-bit add)
B1    per-input cycle sum (9 terms, carry-save, one 15-bit  merged matching
      add), sign, row select and zero-weight mask
B2    request mask, column rotation, wavefront of nine      timeslot matching S(t),
      diagonal steps, inverse rotation                      top diagonal
B3    revalidation (9:1 need select, class select, 12-bit   grants, selections,
      credit compare), matched weight (carry-save, one      reservations, record,
      14-bit add), completion of S(t) for the next merge    completed S(t)
===== ===================================================== ==========================

The random matching register is read by B0 of the previous matching in the
same phase-0 cycle in which A0 clears it, so one register serves both stages.

Permutations
------------

Eight ``wk_lfsr`` instances of lengths 17 to 24 drive a Fisher-Yates shuffle of
eight pipelined swap stages. Stage s swaps position 8 - s with a position drawn
uniformly from 0 to 8 - s. The draw is the top four bits of a 12-bit random
value multiplied by the range, computed one cycle ahead and registered, so the
bias of a draw is below 2^-9. The 12-bit value of stage s is the low window of
LFSR s XORed with the bit-reversed high window of LFSR (s + 3) mod 8, so that
the values of successive cycles are not shifted copies of each other. One
permutation leaves the shuffle every cycle. The last four are held in a
shift register and read together by A0. The LFSR guard reloads the seed of a
register that reaches all zeros.

Retention
---------

In iteration k, input a owns the edge (a, p_k(a)) of weight e_a taken from the
A0 snapshot. The edge is live when its weight is non-zero and neither end is
marked. Edge b is heavier than edge a when e_b > e_a, or when the weights are
equal and b < a. In iterations 1 to 3 a live edge is kept when twice the
weight of the heavier live edges is below the total weight of the live edges,
which is the minimal heaviest set holding at least half of the live weight.
The test is the sign of one sum per edge, in which every live heavier edge
enters as +e_b and every other live edge, the edge itself included, as
-e_b. The negative terms are added as ~e_b with a separate +1 term, so the
whole sum is one carry-save tree and one 15-bit add. Kept edges join M(t) and
mark both ends. Iteration 4 keeps every edge that is still live.

Stage B weights
---------------

Stage A uses the raw weights of its A0 cycle. Stage B uses the weights driven
in its B0 cycle minus every cell of the grant asserted in that same cycle (two
when ``grant_two`` is set), because an input applies a grant only from phase 1
on. A weight never goes below zero, so a weight of one loses one cell. These weights therefore count every grant issued before the matching,
so a cell is never granted twice and an emptied VOQ is not matched again. For
example, input 0 with one cell in VOQ (0,0) and one in VOQ (0,1) is served in
two consecutive timeslots. The stage B weights are also the ones the matching
is recorded with.

Merge
-----

S(t-1) is the previous matching as registered in B2, before revalidation, and
M(t) is the random matching. Both are completed to permutations by pairing
their unmatched inputs, in ascending order, with their unmatched outputs, in
ascending order. These completion edges weigh zero. The union of the two
permutations falls into cycles. Input i steps to output pi(i) of M(t) and back
through S(t-1), and three squarings of this one-step reachability matrix give
the inputs that share a cycle with i. For each input the difference between
its S(t-1) edge weight and its M(t) edge weight is formed in B0, and in B1 the
differences of its cycle are summed. The M(t) half of a cycle is kept when
that sum is negative, so ties keep S(t-1). Completion edges and edges of zero
stage B weight are then dropped.

Fill
----

The fill requests every pair (i, j) of non-zero stage B weight whose input and
output are both unmatched after the merge. Diagonal d holds the pairs with
(j - i) mod 9 = d. The wavefront visits the diagonals in the order
top, top + 1, ... (mod 9) and grants a requested pair when its input and output
are still free. The top diagonal is 0 in the first timeslot after reset and
advances by one every timeslot. The merged pairs together with the fill form
S(t).

Revalidation and reservation
----------------------------

B3 samples weight, need and need_second in phase 3 together with avail,
pool_ok, pool_two and blocked of every port. A pair (i, j) of S(t) is granted
when all of the following hold:

- the current weight of VOQ (i, j) is non-zero,
- pool_ok of output j is set and neither port i nor port j is blocked,
- need.cont is set, or the need fits avail of its class at output j (a field
  fits when its infinite flag is set or the need is at most the available
  value).

The grant moves a second cell when, in addition:

- need_second.valid is set and need_second.cls equals need.cls,
- the current weight is at least 2 and pool_two of output j is set,
- the header and data credits of the first need (zero when it is a
  continuation) plus those of need_second (zero when it is a continuation)
  fit avail of the class.

Otherwise the pair moves one cell and the second stays queued. The grant is
asserted in phase 0 of the next timeslot for one cycle on ``grant_valid``,
``grant_out`` and ``grant_two`` of input i, on ``sel_valid`` and ``sel_src``
of output j, and on ``rsv_valid`` and ``rsv_src`` of output j. ``rsv_need``
carries the need sampled in B3 and ``rsv_need_second`` the second need of a
two-cell grant (all zero otherwise), so the credits of every TLP that starts
in either cell are reserved in the same cycle. Continuation cells are reserved
too, so that the pool counts one cell per granted cell.

Record for the testbench
------------------------

The signals below are in ``wk_sched`` and are valid in the cycle that asserts
the grants of a matching.

================== ============================================================
Signal             Content
================== ============================================================
``match_valid``    per input, S(t) holds a pair for the input
``match_out``      per input, the output of that pair
``match_weight``   sum of the stage B weights over S(t), 14 bits
``used_weight``    stage B weights of the matching, 9 x 9 x 10 bits
``perm``           the four permutations A0 reads in this cycle
================== ============================================================

Reset
-----

Reset clears the phase counter, every matching, the marks, the grants and the
record, loads the LFSR seeds, sets the shuffle stages and the permutation
buffer to the identity and the top diagonal to 0. No grant is asserted before
the second timeslot after reset. Weights driven in the first cycle after
reset can be granted in phase 0 of that second timeslot.

Verification
------------

The testbench in ``dv/sched`` wraps the scheduler in a VOQ occupancy model and
checks every timeslot against a reference model of the rules above, given the
four permutations the scheduler read. It compares the matching, its matched
weight, the stage B weights, the grants, the crossbar selections and the
reservations. The bound checker ``wk_sched_chk`` asserts that every
registered matching is a partial permutation, that grants lie inside S(t),
occur only in phase 0 and never point at a weight that was zero in the
revalidation cycle, that selections and reservations agree with the grants,
and that the phase counter starts at 0 and steps by one.

================= ==============================================================
Test              Check
================= ==============================================================
stale_regrant     one cell each in VOQs (0,0) and (0,1), granted in the two
                  timeslots after arrival, 200 trials
single_input      one input with two to five cells over two or three VOQs,
                  served one per timeslot without a gap
single_edge       three cells in each of the 81 VOQs alone, three consecutive
                  grants
zero_weights      no grant, selection or reservation over 2,000 timeslots
ties              weights of 0 or 4 kept topped up, tied cycles and equal edge
                  weights must occur
revalidate        a pair whose weight, pool, port state or credits fail after
                  the snapshot is held, and granted once released
reservation       random needs, second needs and credits at 0.7 load, reserved
                  needs equal to the sampled ones, drops for credits,
                  continuation grants and two-cell grants must occur
random            20,000 timeslots of mixed load, pattern, masks and credits
lfsr_reseed       each LFSR forced to zero reloads its seed
perm_uniform      chi-square of positions and of successive permutations over
                  90,000 permutations
reset_mid         reset at random points under traffic
two_cell_tlp      two cells of one TLP, the second a continuation, in one grant
                  whose first cell uses all the credits
two_cell_next     a second cell that starts a TLP whose credits fit exactly with
                  the first, both reserved in one grant
two_cell_stays    a second cell that misses credits by one, a full pool or
                  another class stays for the next grant
two_cell_weights  two cells in one VOQ and one in another of the same input,
                  served by two grants in two timeslots, so stage B nets out
                  both granted cells
================= ==============================================================

``make test-sched`` runs these tests. ``make sched-perf`` runs 100,000
timeslots of uniform and diagonal Bernoulli traffic at 0.9 load per input
(diagonal sends input i to output i with probability 1/3 and to output
(i + 1) mod 9 with probability 2/3) and records every timeslot. The check in
``dv/model/sched_model.py`` then replays the recorded stage B weights through
SciPy's ``linear_sum_assignment`` for the maximum matched weight of each
timeslot, and runs a switch that serves a maximum-weight matching of its queue
lengths on the same arrivals. Both switches decide timeslot t from the queues
at the end of timeslot t - 1. Occupancy is the number of queued cells at the
end of a timeslot, and the weight ratio is the matched weight summed over all
timeslots divided by the summed maximum. The target takes about one minute of
one core after the testbench is built, so ``make test`` runs it as well. The
SciPy package must be installed for the check.

Measured results
----------------

Measured with ``make sched-perf`` (seed 1, 100,000 timeslots per pattern).

============= ================= ========= ========= ========= ======== ===========
Pattern       Peak input        Mean      MWM mean  Ratio     Weight   Targets
              occupancy (cells) occupancy occupancy           ratio
============= ================= ========= ========= ========= ======== ===========
uniform       21                85.17     45.27     1.881     0.674    missed
diagonal      46                118.45    37.53     3.156     0.795    missed
============= ================= ========= ========= ========= ======== ===========

The targets are a peak input occupancy of at most 512 cells, a mean occupancy
of at most 1.5 times that of the maximum-weight-matching switch, and a weight
ratio of at least 0.9. The first is met and the other two are missed for both
patterns. With nine ports at 0.9 load the queues are short (about one cell per
VOQ), so most edges of S(t-1) drop to zero weight once granted and the
wavefront fill, which ignores weights, supplies most of each matching. The
fill also favours diagonal d over diagonal d + 1 in eight timeslots of nine,
which is what the diagonal pattern exposes. Note that the test reports the
miss as a known failure while ``SCHED_PERF_KNOWN_FAIL`` is set to ``yes``.

Timing was estimated before placement only. Each submodule was synthesized
with Yosys and ABC against the ASAP7 RVT slow-corner libraries at a 2,604 ps
clock, with 100 ps of input delay, an ideal clock and no wire load, and timed
with OpenSTA. The sign-off flows (``make synth`` and ``make pnr``) have not
been run on the scheduler.

================= ======== ============ ================================================
Module            Cells    Worst slack  Worst path
================= ======== ============ ================================================
wk_sched_perm     1,816    2,063 ps     draw and swap stages
wk_sched_iter     18,724   1,098 ps     A1 to A3 keep test
wk_sched_merge    14,821   742 ps       B0 completion of M(t) and cycle membership
wk_sched_fill     1,859    1,234 ps     B2 wavefront
wk_sched_grant    4,389    1,669 ps     B3 revalidation
================= ======== ============ ================================================
