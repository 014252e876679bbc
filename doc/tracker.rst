Completion tracker
==================

``wk_cpl_tracker`` holds the 64 tags of host requests. The host bridge takes
a tag for each memory read and configuration request it sends to a root port,
and looks up each completion that comes back. The tracker matches the
completion against the request by a direct index, follows the byte count and
lower address through a read that returns in several completions, and ends a
request that gets no final completion in time, or whose port is contained.
Its time base, expiry stamps, tag state and sweeper are triplicated, so that a
single upset can neither end a request early nor keep it alive past its
timeout.

The unit is split into the tag store (``wk_cpl_tracker_store``), the time base
(``wk_cpl_tracker_time``), the lookup pipeline (``wk_cpl_tracker_match``) and
the sweeper (``wk_cpl_tracker_sweep``). The commit stage, the allocator and
the error and upset outputs are in ``wk_cpl_tracker`` itself. Types and widths
are in ``wk_cpl_tracker_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - 
     - Core clock and synchronous reset
   * - ``tag``
     - ``wk_tag_if.tracker``
     - Allocation, lookup, result and end event handshakes with the host
       bridge, and requests it drops toward a blocked port (see
       `Host port <host.rst>`_)
   * - ``depart``
     - ``wk_depart_if.tracker``
     - Departure check of a host request leaving input 8 (``check``,
       ``tag``, ``live``), reinitialization of input 8 (``purge``) and input
       8 holding no request (``empty``)
   * - ``blk``
     - ``wk_blk_cfg_if.unit``
     - ``prescale`` and ``cpl_timeout`` (CPL_PRESCALE and CPL_TIMEOUT)
   * - ``contain``
     - ``wk_contain_if.unit``
     - ``tags_valid``, ``tags_port`` and ``tags_done`` of step 4. The other
       done bits and ``discard_pulse`` are driven low
   * - ``err[8]``
     - ``wk_err_if.src``
     - ERR_CPL_TIMEOUT and ERR_UNEXPECTED_CPL, one interface per root port
   * - ``upset``
     - ``wk_upset_if.src``
     - Disagreements of UPSET_PRESCALER, UPSET_TIME_BASE, UPSET_EXPIRY_STAMP
       and UPSET_TAG_STATE

Tag store
---------

Each of the 64 entries holds the fields below. The tag field of a request is
the generation in bits 7:6 and the index in bits 5:0.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Field
     - Bits
     - Storage and use
   * - Valid, generation
     - 1, 2
     - Triplicated. Reset to free with generation 0. The generation advances
       when the tag is ended by a timeout or by containment, and stays when a
       final completion ends it
   * - Departed
     - 1
     - Triplicated. Set when the request leaves input 8, cleared at
       allocation
   * - Queued
     - 1
     - Triplicated. Set when input 8 takes the request, cleared when it
       leaves input 8 or is flushed (see `Requests in input 8`_)
   * - Purged
     - 1
     - Triplicated. Set when input 8 reinitializes while the request is
       queued there, or when the bridge drops the request, cleared at
       allocation
   * - Expiry stamp
     - 25
     - Triplicated. Tick count at which the request times out
   * - Port, kind, context
     - 4, 2, 8
     - Flops written at allocation. Returned with the result or end event
   * - Remaining bytes, next lower address
     - 13, 7
     - Flops. Set from ``alloc_byte_count`` (0 meaning 4096) and
       ``alloc_lower_addr``, advanced by each matching completion that does
       not end the request

Allocation
~~~~~~~~~~

The tag offered on ``alloc_tag`` is the lowest index that is free and not
queued, with its current generation. It is held in a triplicated register
and chosen one cycle ahead, so ``alloc_ready`` and ``alloc_tag`` come
straight from flops. When the offered tag is taken, the register moves to the
lowest such index other than that one. A tag freed by a commit in cycle c is
offered from cycle c + 2. ``alloc_ready`` is low while ``rst_n`` is low and
while every index is in use or queued. It is high in the first cycle after
reset, offering tag 00h.

An allocation writes the entry and sets the stamp to the tick count plus
CPL_TIMEOUT plus one, with a CPL_TIMEOUT of 0 taken as 1. The extra tick
covers the part of the current tick that has already gone, so no request can
expire early.

Pipeline
--------

Lookups and expiries share one commit stage, which rechecks the voted valid
bit and generation of the tag in the cycle it writes them. Cycles are counted
from the lookup transfer (L0) and from the sweeper's visit of a tag (S0).

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Cycle
     - Lookup
     - Expiry
   * - L0
     - Transfer. The fields are registered, the requester ID compared with
       0000h and the completion's size in bytes worked out
     - 
   * - L1, S0
     - The entry of the tag index is read
     - The sweeper visits one index and reads its voted state, stamp and
       port
   * - L2, S1
     - Match, final and error are decided, once against the entry as
       committed and once against the entry as the lookup in the commit
       stage would leave it
     - The elapsed ticks (time base minus stamp) and the port are tested.
       An expired tag, or in a containment pass a tag of the port, becomes
       the end candidate
   * - L3, S2
     - Commit. ``result_valid`` is raised, the progress fields or the valid
       bit are written
     - Commit when no lookup is in the stage and ``end_ready`` is high.
       ``end_valid`` is raised, the tag is freed and its generation advanced

Results therefore come exactly three cycles after their lookups, one per
lookup, and an end event comes in the cycle it commits. A lookup sees every
request allocated up to its own transfer cycle and every commit before its
own. The commit of cycle L1 is forwarded into L2, and the choice between the
two decisions of L2 is made in L3 from whether the lookup ahead matched. Back
to back completions of one read, one per cycle, are therefore checked at full
rate.

A lookup always commits in the cycle it reaches the commit stage. An end
candidate waits while a lookup occupies the stage or ``end_ready`` is low,
and the sweeper stops behind it. While a candidate is kept waiting by a
lookup, ``lookup_ready`` is low, so it commits within four cycles once
``end_ready`` is high. A candidate whose tag is no longer in use with its
generation when it reaches the commit stage is dropped.

Departure check
~~~~~~~~~~~~~~~

Input 8 raises ``depart.check`` with the tag of a host request in the cycle
the request's first beat is on the crossbar, and takes ``depart.live`` in the
same cycle. The check is evaluated in the commit stage against the voted tag
state. ``live`` is 1 when all of the following hold, and the request then
crosses and the tag is marked departed:

* the tag index is in use with the generation of the request's tag,
* the tag has not departed since its allocation,
* no end event and no final completion of the tag commits in this cycle.

Otherwise ``live`` is 0, and the request crosses with the kill flag and is
dropped at its output. A tag is therefore either departed or ended while its
request is queued, never both. A departed request that gets no final
completion times out like any other, and the check does not change when or
how a tag ends. ``live`` depends only on the voted state and the commit stage,
so any number of checks can be made in a cycle.

Requests in input 8
~~~~~~~~~~~~~~~~~~~

The bridge raises ``enter_valid`` with ``enter_index`` in the cycle input 8
takes the first beat of a tagged request, and the queued bit of that index is
set. It is cleared by any departure check of the index, whether ``live`` is 1
or 0, and in every cycle in which ``tags_valid`` is high for the request's
port. The second case relies on two facts. The flush step of a port's
sequence has discarded every request toward it in input 8 before the tags
step starts, and the bridge drops a request toward a blocked port in its
output register instead of sending it.

An index whose queued bit is set is never offered, even after its tag has
ended. A request that times out or is ended by containment while it waits in
input 8 therefore keeps its index until it leaves, so its generation cannot
be reached again by later requests and its departure check always fails. At
most one request of each index is ever in input 8. If enter and an end event
of one tag meet in a cycle, the request enters and the index is held.

A request whose header beat has a double-bit error in input 8 is discarded
without a departure check, because its tag cannot be read. The request ends
at its timeout. Its index stays out of allocation until input 8 raises
``depart.empty``, which it does while it holds no host request, and every
queued bit is cleared in each such cycle. An enter in the same cycle keeps its
bit set.

When input 8 reinitializes it raises ``depart.purge`` for one cycle. Every
index whose request is queued and in use is then marked purged, and every
queued bit is cleared, so an index held by a request that had already ended
is offered again. ``purge`` also starts a pass of 64 visits. A visited tag
that is in use and purged becomes an end candidate with ``end_timeout`` 0,
unless it has also expired, and commits like a containment end. Every
request that was queued ends within 68 cycles of ``purge`` when no end is held
back. A request that input 8 takes after the purge cycle is not marked.

The bridge raises ``drop_valid`` with ``drop_tag`` in the cycle it drops a
tagged request toward a blocked port before the request enters input 8. If
that tag is in use with that generation, it is marked purged, and a pass of 64
visits starts as for ``purge``. The request ends within 68 cycles of
``drop_valid`` when no end is held back. A request can take its tag after the
containment pass of its port has visited the index, and this is how it ends.

Meetings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Final completion and expiry of one tag in the same commit cycle
     - The completion commits and ends the request. The candidate finds the
       tag free in the next cycle and is dropped
   * - Final completion one cycle before the expiry
     - As above
   * - Completion one cycle after the expiry
     - The end event stands. The completion finds a free tag, or the next
       generation, and does not match
   * - Completion that does not end the request, meeting its expiry
     - The completion matches, and the end event follows when the stage is
       free
   * - Expiry and containment of one tag in the same visit
     - One end event, reported as a timeout
   * - Departure check and end event of one tag in the same cycle
     - The end event stands and ``live`` is 0, so the request is killed
   * - Departure check one cycle before the end event
     - ``live`` is 1 and the request crosses. The end event follows as an
       ordinary timeout or containment end
   * - Departure check and final completion of one tag in the same cycle
     - The completion commits and ``live`` is 0
   * - Drop of a request and a containment or timeout end of its tag in the
       same cycle, or drop of a tag already ended
     - One end event. The drop marks the index at most, and the visit finds
       the tag free or of a later generation

Matching
--------

A completion matches when all of the following hold in the commit stage:

* the tag index is in use with the generation of the completion's tag,
* the requester ID is 0000h,
* ``lookup_port`` equals the port the request was sent to,
* the byte count (0 meaning 4096) equals the remaining bytes,
* the lower address equals the next lower address.

A completion that does not match changes nothing. Its size is its length in
dwords times 4, less bits 1:0 of its lower address, and ``lookup_length`` of 0
means no data. The outcome of a match is decided as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 15 15 20

   * - Completion
     - Final
     - Error
     - Entry after
   * - Status other than SC, or EP set
     - 1
     - 1
     - Free
   * - SC without data, for a read
     - 1
     - 1
     - Free
   * - SC, for a configuration request
     - 1
     - 0
     - Free
   * - SC, memory read, size at least the remaining bytes
     - 1
     - 0
     - Free
   * - SC, memory read, smaller
     - 0
     - 0
     - Remaining bytes less the size. Next lower address is the completion's
       rounded down to a dword plus 4 times the length, modulo 128

Time base and timeout
---------------------

The prescaler counts cycles from 0 and gives a tick when it reaches
CPL_PRESCALE, so a tick is CPL_PRESCALE + 1 cycles. A lowered CPL_PRESCALE
ticks at once instead of waiting for the count to wrap. The tick counter is
25 bits, one more than CPL_TIMEOUT, and a stamp has expired when bit 24 of the
tick count minus the stamp is clear. A change of CPL_PRESCALE changes the tick
length for the requests already outstanding. A change of CPL_TIMEOUT applies
from the next allocation.

The timeout is T = (CPL_PRESCALE + 1) x CPL_TIMEOUT cycles.

.. list-table:: Ranges at 384 MHz
   :header-rows: 1
   :widths: 30 25 45

   * - Setting
     - Range
     - Note
   * - CPL_PRESCALE
     - 0 to 65535
     - Tick of 2.6 ns to 170.7 us
   * - CPL_TIMEOUT
     - 1 to 16,777,215 ticks
     - 0 is taken as 1
   * - T
     - 1 cycle to 1.0995 x 10\ :sup:`12` cycles
     - 2.6 ns to 2863 s, in steps of one tick
   * - 1 us
     - CPL_PRESCALE 383, CPL_TIMEOUT 1
     - 
   * - 50 ms (reset)
     - CPL_PRESCALE 383, CPL_TIMEOUT 50,000
     - 
   * - 4 s
     - CPL_PRESCALE 383, CPL_TIMEOUT 4,000,000
     - 

Sweep
~~~~~

The sweeper visits one index per cycle, continuing from where it stopped.
Every tick starts a pass of 64 visits, the first of them in the tick cycle
itself, whose test in S1 already sees the new tick count. A tick during a
pass starts a new pass of 64 from the current index. With ticks longer than
64 cycles the sweeper idles between passes, and with shorter ones it never
stops.

A stamp is reached at most one tick after the allocation cycle plus T, and
the pass started by that tick visits the index within 64 cycles. When no end
candidate is held back, the end event of a request that got no final
completion therefore comes between T + 2 and T + CPL_PRESCALE + 65 cycles
after its allocation, and both limits occur. The upper limit is the timeout
plus one tick plus 64 cycles, the sweep of the specification. Each cycle in
which ``end_ready`` is low or a result is presented can delay it by one more
cycle.

The expiry test works modulo 2\ :sup:`25` ticks. A request that stays expired
and unended for 2\ :sup:`24` ticks, because ``end_ready`` is held low that
long, is no longer seen as expired.

Containment
-----------

When ``tags_valid`` rises, the sweeper runs a containment pass of 64 visits
alongside any tick passes. Every visited tag that is in use toward
``tags_port`` becomes an end candidate with ``end_timeout`` 0, unless it has
also expired. ``tags_done`` rises once the pass is complete and its last
candidate has committed, no later than 68 cycles after ``tags_valid`` when no
end is held back. It stays high while ``tags_valid`` is held and falls with
it. Every request to the port allocated by the cycle ``tags_valid`` rises is
ended by then. A request allocated later may or may not be ended by the pass.
The host bridge sends no such request into input 8. It drops the request and
reports it on ``drop_valid``, which ends the tag (see `Requests in input 8`_).

Upset protection
----------------

Every triplicated register is a ``wk_tmr_reg``. Its copies are voted every
cycle and rewritten with the voted value on the next edge, and each copy
carries a keep attribute so that synthesis does not merge them. A
disagreement raises its group's bit of ``upset.disagree`` for one cycle, the
cycle after the upset. The instances below are also where the testbench
injects upsets.

.. list-table::
   :header-rows: 1
   :widths: 38 12 50

   * - Instance
     - Bits
     - Group
   * - ``u_time.u_prescaler``
     - 16
     - UPSET_PRESCALER
   * - ``u_time.u_ticks``
     - 25
     - UPSET_TIME_BASE
   * - ``u_sweep.u_ctrl``, ``u_sweep.u_visit``, ``u_sweep.u_candidate``
     - 29, 41, 11
     - UPSET_TIME_BASE. Sweep position, pass counts and containment state,
       and the S1 and S2 registers
   * - ``u_store.g_tag[i].u_stamp``
     - 25
     - UPSET_EXPIRY_STAMP
   * - ``u_store.g_tag[i].u_state``
     - 3
     - UPSET_TAG_STATE
   * - ``u_store.g_tag[i].u_departed``, ``u_store.g_tag[i].u_queued``,
       ``u_store.g_tag[i].u_purged``
     - 1, 1, 1
     - UPSET_TAG_STATE
   * - ``u_pick``
     - 9
     - UPSET_TAG_STATE. The offered tag

The port, kind, context and progress fields and the lookup pipeline are not
triplicated. An upset there can make one completion match wrongly or fail to
match, which the timeout then answers.

Errors
------

ERR_CPL_TIMEOUT is raised on ``err[p]`` in the cycle after the end event of a
timeout of a request to root port p. ERR_UNEXPECTED_CPL is raised on
``err[p]`` in the cycle after a result without a match, where p is
``lookup_port``. No error is raised for an unmatched completion whose
``lookup_port`` is 8. ``hdr_valid`` is always 0, because the tracker does not
see the header.

Reset
-----

Reset frees every tag, clears every departed, queued and purged bit, sets
every generation to 0, clears the time base and stops the sweeper and any
containment pass.
Lookups in flight get no result and candidates no end event. Completions of
requests sent before the reset find free tags and do not match.
