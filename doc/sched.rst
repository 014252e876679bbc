Crossbar scheduler
==================

``wk_sched`` computes one crossbar matching per timeslot for the nine inputs
and nine outputs of the cell switch. It implements FSA-M as described in "A new
approach for scheduling in cell-based routers" (Baklavas and Roumeliotis,
section 3) with N = 9, I = 4 iterations and f = 1/2. The previous timeslot's
matching is kept, a random matching is drawn from four permutations in four
iterations over the unmarked ports and its heaviest edges are retained, the two
matchings are merged cycle by cycle, and the rest is filled to a maximal
matching over non-zero weights, heavier pairs first. Each iteration draws by
weight and lets its permutation decide the ties (see Departures from FSA).
Each matching takes two timeslots (stages A and B), and a new one starts every
timeslot.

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
of timeslot n + 2. No cycle holds more than one draw and one carry-propagate
sum of 16 bits or less, and every cycle meets 384 MHz at the ASAP7 slow corner
without a multicycle path (see Measured results).

===== ===================================================== ==========================
Cycle Logic                                                 Registers written
===== ===================================================== ==========================
A0    weights net of the cells granted in this cycle (one   draw weights, difference
      10-bit subtraction each), saturated to 3 bits.        codes, tie bits of
      Difference codes of every two draw weights in a row   iteration 1, permutations
      and in a column (648 3-bit comparisons). Tie bits of  2 to 4, marks cleared
      iteration 1 from its permutation
A1    iteration 1: request and grant over the unmarked      marks, retained edges,
      ports (two AND-reductions of prepared bits), 9:1      tie bits of the next
      select of 3-bit weights, 36 3-bit comparisons,        iteration
      carry-save tree of 18 terms, one 8-bit add, sign.
      Tie bits of the next iteration
A2    iteration 2, as A1                                    as A1
A3    iteration 3, as A1                                    as A1
B0    iteration 4 draw from the marks and tie bits left by  stage B weights, non-zero
      A3, giving M(t). Adjacency of the non-zero edges of   flags, component
      S(t-1) and M(t), three boolean squarings. Per-input   membership, edge
      edge difference (select, 3:2, 12-bit add)             differences, copy of M(t)
B1    per-input component sum (9 terms, carry-save, one     merged matching, offer
      15-bit add), sign, row select and zero-weight mask.   and accept orders
      Offer and accept orders of the fill (648 10-bit
      comparisons, diagonal order on ties)
B2    request mask, one offer and accept round over the     timeslot matching S(t),
      prepared orders, column rotation, wavefront of nine   top diagonal
      diagonal steps, inverse rotation
B3    revalidation (9:1 need select, class select, 12-bit   grants, selections,
      credit compare), matched weight (carry-save, one      reservations, record
      14-bit add)
===== ===================================================== ==========================

The marks, the retained edges, the draw weights, the codes and the tie bits
are read by B0 of the previous matching in the same phase-0 cycle in which A0
reloads them, so one set of registers serves both stages.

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
shift register and read together by A0, which keeps the second to fourth in a
register of its own. The LFSR guard reloads the seed of a register that
reaches all zeros.

Random matching
---------------

Stage A works on draw weights of 3 bits. The A0 weight of edge (i, j) is
saturated at 7, and each iteration then takes one cell off the edges of one
matching, stopping at zero:

=================== ======================================================
Iteration           Cells taken off
=================== ======================================================
1 (A1)              the edges of M(t-1), the random matching that stage B
                    merges in the same timeslot
2 to 4 (A2, A3, B0) the edges of the merged S(t-1), which B1 registers at
                    the end of phase 1
=================== ======================================================

The merge keeps the matching to take off in a register of its own, loaded with
M(t-1) at the end of phase 0 and with the merged S(t-1) at the end of phase 1,
so the iterations read it without decoding the phase first.

Both are guesses of S(t-1), whose grants leave the VOQs after stage A has
sampled them. An edge is live in an iteration when its draw weight is non-zero
there. An edge whose last cell the merged S(t-1) takes is therefore not drawn
in iterations 2 to 4.

Each iteration draws its matching in one request and grant round over the live
edges between unmarked ports. Every unmarked input requests its heaviest live
edge to an unmarked output, and every output grants its heaviest request. Ties
on both sides go to the smaller distance d(i, j) = (position of j in p_k - i)
mod 9. Input i prefers output p_k(i), and output j prefers the input whose
number is the position of j in p_k. A full tie therefore draws exactly the
permutation's matching, input i taking p_k(i).

A0 prepares the comparisons. For every two edges in one row or one column it
registers a 4-bit code whose bit n is set when the first draw weight exceeds
the second by more than n - 2. Because each side loses 0 or 1 cell, the code
holds both "heavier" and "at least as heavy" for every combination of cells
taken off, so the request and the grant are AND-reductions of code bits
selected by the taken matching. The tie bits of iteration k are registered in
the cycle before it from p_k.

In iterations 1 to 3 a drawn edge is kept when twice the weight of the heavier
drawn edges is below the total weight drawn, which is the minimal heaviest set
holding at least half of it. Edge b is heavier than edge a when its draw weight
is larger, or when the weights are equal and b < a. The test is the sign of one
sum per edge, in which every heavier edge enters as +e_b and every other drawn
edge, the edge itself included, as -e_b. The negative terms are added as ~e_b
with a separate +1 term, so the whole sum is one carry-save tree and one 8-bit
add. The comparisons of the keep test are made after the draw on the 3-bit
weights of the drawn edges, not prepared in A0. A 3-bit comparison is about as
deep as selecting one of the 72 prepared bits that each pair of inputs would
need, and A1 to A3 keep 715 ps of slack this way (see Measured results). Kept
edges join M(t) and mark both ends. Iteration 4 keeps every edge it draws and is drawn in B0, where it
takes the place of the completion of M(t) that a cycle merge would need.

Departures from FSA
-------------------

Step 1 of FSA in the reference documents draws each iteration's matching
uniformly at random over the unmarked ports. This scheduler draws it by weight
and uses the permutation only to break ties, which are the common case at 0.9
load. At nine ports and that load most VOQs hold zero to two cells, so a
uniform draw mostly lands on empty or one-cell VOQs, and the light edges it
keeps block heavier pairs through the merge. Section 3 of the reference
documents calls FSA's random matching non-uniformly random, and the weighted
draw is such a form. The
previous matching is still kept, the random matching is still drawn from an
LFSR-driven permutation over four retention iterations that keep its heaviest
edges, the merge still keeps the heavier half of each cycle and the fill still
makes the result maximal.

Stage A also departs from the algorithm's single snapshot. It cannot see the
arrivals of the timeslot in which stage B works, and it takes the guesses of
S(t-1) above off its weights. Its weights saturate at 7. The figures of every
form are given under Measured results.

Stage weights
-------------

Both stages use the weights driven in their phase-0 cycle minus the cells of
the grant asserted in that same cycle (two when ``grant_two`` is set), because
an input applies a grant only from phase 1 on. The subtraction stops at zero.
Stage B therefore counts every grant issued before its matching, so a cell is
never granted twice and an emptied VOQ is not matched again. For example,
input 0 with one cell in VOQ (0,0) and one in VOQ (0,1) is served in two
consecutive timeslots. Stage A works on weights one timeslot older, net of the
grants issued up to its A0 cycle, saturated and reduced by the guesses of
S(t-1) as described under Random matching. The stage B weights are also the
ones the matching is recorded with.

Merge
-----

S(t-1) is the previous matching as registered in B2, before revalidation, and
M(t) is the random matching. Inputs i and k belong to one component of the
union when the S(t-1) edge of one and the M(t) edge of the other share an
output and both edges have a non-zero stage B weight. Because each input and
each output carries at most one edge of either matching, a component is an
alternating cycle or an alternating path, and a path is treated as a cycle
closed by an edge of zero weight. Three squarings of the one-step adjacency
give the inputs of every component. For each input the difference between its
S(t-1) edge weight and its M(t) edge weight is formed in B0, and in B1 the
differences of its component are summed. M(t) is drawn by iteration 4 in that
same B0 cycle, so the difference is formed for each of the nine edges that M(t)
may hold at the input and for none, from the weights, grants and S(t-1) known
at the start of the cycle, and the drawn edge then selects one of the ten. The
M(t) half of a component is kept when that sum is negative, so ties keep
S(t-1). Edges of zero stage B weight are then dropped.

Completing both matchings to permutations would also give cycles, but the
completion edges and the edges of zero weight join unrelated paths, and the
heavier half of a joined cycle can then drop the heavier edges of one of its
paths. An edge of zero weight is lost from either half, so it links nothing.

Fill
----

The fill requests every pair (i, j) of non-zero stage B weight whose input and
output are both unmatched after the merge. Diagonal d holds the pairs with
(j - i) mod 9 = d. The top diagonal is 0 in the first timeslot after reset and
advances by one every timeslot. Pairs are ordered by stage B weight, heavier
first, and on equal weight by diagonal in the order top, top + 1, ... (mod 9).
B1 compares every two pairs that share an output and every two that share an
input and registers the result.

B2 then runs one offer and accept round. Every requested output offers to its
first requesting input in that order, and every input that receives offers
accepts its first one. The requests whose input and output are both left free
go to a wavefront, which visits the diagonals in the order top, top + 1, ...
and grants a pair when its input and output are still free. The merged pairs,
the accepted pairs and the wavefront pairs together form S(t), which is a
maximal matching over the non-zero weights.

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

Reset clears the phase counter, every matching, the marks, the draw weights,
the difference codes, the tie bits, the stage B weights, the fill orders, the
grants and the record, loads the LFSR seeds, sets the shuffle stages and the
permutation buffer to the identity and the top diagonal to 0. No grant is asserted before
the second timeslot after reset. Weights driven in the first cycle after
reset can be granted in phase 0 of that second timeslot.

Verification
------------

The testbench in ``dv/sched`` wraps the scheduler in a VOQ occupancy model and
checks every timeslot against a reference model of the rules above, given the
four permutations the scheduler read. It compares the matching, its matched
weight, the stage B weights, the grants, the crossbar selections and the
reservations in every timeslot, and the edges drawn by every iteration in its
own cycle. The bound checker ``wk_sched_chk`` asserts that every iteration
draws a partial permutation of live edges between unmarked ports, that every
registered matching is a partial permutation, that every merged pair lies in
S(t-1) or M(t) and has a non-zero stage B weight, that S(t) holds every merged
pair and no pair of zero weight and is maximal over the non-zero weights, that
grants lie inside S(t), occur only in phase 0 and never point at a weight that
was zero in the revalidation cycle, that selections and reservations agree with
the grants, and that the phase counter starts at 0 and steps by one.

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
two_cell_mix      eight one-cell TLPs in one VOQ needing one and two data
                  credits, four two-cell grants when three data credits are
                  available and eight one-cell grants when two are
full_tie          every weight equal after a timeslot of zero weights, or every
                  weight 7 or more, with no grant, iteration 1 draws input i to
                  p_1(i) for all nine inputs, 60 trials
zero_input        one input at a time with only zero weights under 0.9 load,
                  never drawn by any iteration
heavier_request   two inputs request one output with draw weights two or more
                  apart, or one saturated, and the heavier is granted in
                  iteration 1, 100 trials
emptied_edge      under 0.9 and 0.6 load, no iteration 2 to 4 draws an edge
                  whose one cell the merged S(t-1) takes, and such edges
                  between unmarked ports must occur
saturation        a permutation of VOQs above 1,023 cells with a few light cells
                  elsewhere, every heavy VOQ granted in every timeslot while
                  its weight stays at 1,023
================= ==============================================================

``make test-sched`` runs these tests. ``make sched-perf`` runs 100,000
timeslots of uniform and diagonal Bernoulli traffic at 0.9 load per input
(diagonal sends input i to output i with probability 1/3 and to output
(i + 1) mod 9 with probability 2/3) and records every timeslot. The check in
``dv/model/sched_model.py`` rebuilds the queues from the recorded arrivals and
grants, requires the record to hold every timeslot and the recorded stage B
weights to equal the rebuilt queues, replays those weights through SciPy's
``linear_sum_assignment`` for the maximum matched weight of each timeslot, and
runs a switch that serves a maximum-weight matching of its queue lengths on
the same arrivals. Both switches decide timeslot t from the queues
at the end of timeslot t - 1. Occupancy is the number of queued cells at the
end of a timeslot, and the weight ratio is the matched weight summed over all
timeslots divided by the summed maximum. The target takes about one minute of
one core after the testbench is built, so ``make test`` runs it as well. The
SciPy package must be installed for the check.

``make sched-perf`` then repeats both patterns with every VOQ of two cells or
more offering its next cell as a continuation, and prints the mean and peak
occupancy and the number of two-cell grants of each run beside the figures
above. These runs are not recorded and are not compared with the
maximum-weight-matching switch, whose targets are defined with one cell per
matched pair.

The same script holds a model of the scheduler's algorithm with the pipeline
delays of ``wk_sched`` (stage A on net weights one timeslot older than stage B,
stage B on weights net of every grant) and one cell per matched pair. It
replays named variants on the recorded arrivals next to the maximum-weight
switch, for example ``make sched-perf SCHED_PERF_VARIANTS="uniform wk_sched"``,
with ``SCHED_PERF_VARIANT_SLOTS`` to shorten the replay and
``SCHED_PERF_JOBS`` to replay several variants at a time. The variant
``wk_sched`` is the algorithm of this chapter. Its figures differ from the
testbench's only through the permutations, which the model draws from its own
seeded generator.

Measured results
----------------

Measured with ``make sched-perf`` (seed 1, 100,000 timeslots per pattern).

============= ================= ========= ========= ========= ======== ===========
Pattern       Peak input        Mean      MWM mean  Ratio     Weight   Targets
              occupancy (cells) occupancy occupancy           ratio
============= ================= ========= ========= ========= ======== ===========
uniform       15                65.78     45.27     1.453     0.8785   weight
                                                                       missed
diagonal      18                49.64     37.53     1.323     0.9513   met
============= ================= ========= ========= ========= ======== ===========

The runs with two-cell grants use the same seed and are measured by the
testbench alone.

============= ================= ========= ===============
Pattern       Peak input        Mean      Two-cell grants
              occupancy (cells) occupancy
============= ================= ========= ===============
uniform       7                 21.45     119,421
diagonal      4                 11.46     128,140
============= ================= ========= ===============

The targets are a peak input occupancy of at most 512 cells, a mean occupancy
of at most 1.5 times that of the maximum-weight-matching switch, and a weight
ratio of at least 0.9. Every target is met except the weight ratio under
uniform traffic. The test reports that miss as a known failure only while it
matches ``SCHED_PERF_KNOWN_MISS`` in name and figure, and fails on any other
miss.

The variants below were replayed by the scheduler model on the first 20,000
timeslots of the same arrivals, with ``make sched-perf SCHED_PERF_VARIANTS=...
SCHED_PERF_VARIANT_SLOTS=20000``. Each row changes one thing against the row it
names, and the maximum-weight-matching switch holds 45.23 cells (uniform) and
37.21 cells (diagonal) over these timeslots.

===================== ================================== ============= =============
Variant               Change                             Uniform       Diagonal
                                                         ratio, weight ratio, weight
===================== ================================== ============= =============
planned               first form of this scheduler:      1.883, 0.674  3.073, 0.794
                      independent uniform draws
uniform               previous form: uniform draw over   1.724, 0.717  2.623, 0.854
                      the unmarked ports
weighted-grants       weighted draw, stage A net of the  1.591, 0.833  1.722, 0.928
                      issued grants only
weighted-again        S(t-2) taken off again in every    1.553, 0.842  1.225, 0.942
                      iteration
weighted-merged       merged S(t-1) taken off in         1.485, 0.863  1.262, 0.950
                      iterations 2 to 4
weighted-merged-3     the same on 3-bit weights          1.485, 0.863  1.258, 0.950
wk_sched              M(t-1) instead of S(t-2) in        1.434, 0.877  1.317, 0.951
                      iteration 1
union-estimate        M(t-1), else S(t-2), in            1.446, 0.879  1.289, 0.952
                      iteration 1
filled-later          S(t-1) after the fill in           1.434, 0.879  1.313, 0.951
                      iterations 2 to 4
fresh-fourth          iteration 4 live by stage B's      1.432, 0.879  1.316, 0.951
                      weights
bits-2                2-bit weights in stage A           1.453, 0.872  1.228, 0.944
bits-10               10-bit weights in stage A          1.434, 0.877  1.296, 0.951
keep-quarter-first    iteration 1 keeps a quarter        1.453, 0.878  1.285, 0.954
keep-all              iterations 1 to 3 keep every edge  1.468, 0.873  1.426, 0.940
weighted-greedy-fill  ideal heaviest-first fill          1.442, 0.878  1.317, 0.951
degree-fill           ideal fill, fewest alternatives    1.445, 0.879  1.317, 0.951
                      first on equal weight
merge-ties-random     merge ties keep M(t)               1.477, 0.878  1.425, 0.953
unpipelined           wk_sched with no pipeline delay    1.385, 0.940  1.225, 0.976
oracle                stage A sees stage B's weights     1.376, 0.940  1.222, 0.974
===================== ================================== ============= =============

The weighted draw removes most of the loss of the uniform draw. The remaining
loss under uniform traffic is the timeslot of arrivals that stage A cannot
see. With no pipeline delay, or with stage A given the weights that stage B
will see, the weight ratio reaches 0.940, while no form that can be built in
two timeslots exceeds 0.879. Neither the fill nor the retention fraction
changes this. Iteration 1 takes off M(t-1) rather than S(t-2), because that
gains 0.014 of weight ratio and 0.05 of occupancy ratio under uniform traffic,
while the diagonal targets are met by both.

Timing before placement is measured with ``make synth SYNTH_TOP=wk_sched``
(the ASAP7 slow corner, a 2,604 ps clock, an ideal clock and no wire load). On
the current RTL the scheduler alone maps to 129,290 cells and 15,640 um2, and
no setup path fails: the worst runs from an input's weights into the merge's
component marks (+758.6 ps, 24 levels), the next from the merge's taken marks
into stage A's marks (+932.8 ps, 33 levels) and from an input's weights into
stage A's row codes (+1,024.0 ps). Hold is +61.7 ps. The table below is from
the RTL before the two changes described next, when the scheduler mapped to
117,552 cells and 14,418 um2, of which stage A (``wk_sched_iter``) took 55,028
cells and 6,710 um2.

=============================== ============ =====================================
Path                            Worst slack  Logic
=============================== ============ =====================================
B0, marks to edge differences   636 ps       iteration 4 draw, weight select, one
                                             12-bit add
A1 to A3, marks to marks        715 ps       draw, weight select and comparisons
                                             of the drawn edges, carry-save sum,
                                             sign
B0, weights to components       819 ps       stage B weights, adjacency, three
                                             squarings
A0, weights to codes            1,089 ps     net weights, saturation, difference
                                             codes
B3, weights and needs to grants 1,134 ps     revalidation
B2, merged matching to S(t)     1,233 ps     offer and accept round, wavefront
B1, edge differences to merged  1,390 ps     component sum, sign, row select
=============================== ============ =====================================


The layout flow (``make pnr PNR_TOP=wk_sched``) took the two paths at the top
of this table below zero once wires and the phase register's fan-out were
placed. With the phase decode in front of the
subtraction of stage A and the difference of B0 formed after iteration 4's
draw, the worst path after detailed placement ran from the phase register
through iteration 4 into the B0 differences, at -14.1 ps, and the A1 to A3
marks followed at +17.9 ps; the whole layout then ended at -98.3 ps at the slow
corner. The subtraction now reads its own register and the differences are
formed ahead of the draw, as described above, with the same grants in every
cycle (the scheduler bench and ``make sched-perf`` give the same figures). On
that RTL the layout reached +187.5 ps after detailed placement, +162.2 ps after
clock tree synthesis and +52.2 ps after global routing at the slow corner; its
detailed routing needs more memory than the machine's 24 GB, so no routed
figure exists (see the README known issues).
