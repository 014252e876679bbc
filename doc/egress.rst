Egress transaction layer
========================

Each root port has one ``wk_tl_egress``. It keeps the credit ledger of the link
partner, broadcasts the available credits and the port's MPS to every input,
arbitrates the credit claims, and passes the TLPs released by its reassembly
unit to the data link layer. The inputs cut every TLP to the port's MPS when
it entered the block, so the egress only checks each TLP against the current
MPS. Because every TLP's credits were reserved when its first cell was
granted, nothing here waits for credits.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous active-low reset
   * - ``tlp_in``
     - ``wk_tlp_if.dst``
     - Whole TLPs from the reassembly unit of this output
   * - ``tlp_out``
     - ``wk_tlp_if.src``
     - TLPs toward the data link layer
   * - ``fc``
     - ``wk_fc_if.egress``
     - The partner's limits from InitFC and UpdateFC, and ``init_done``
   * - ``credit``
     - ``wk_credit_if.ledger``
     - ``avail``, ``mps`` and claims out, reservations and claim requests in
   * - ``cfg``
     - ``wk_port_cfg_if.route``
     - ``mps`` of the port
   * - ``ledger``
     - ``wk_reasm_ledger_if.ledger``
     - Unit completions, purges and clears from the reassembly unit
   * - ``contain``
     - ``wk_contain_if.unit``
     - ``blocked[PORT]`` in, which ends claims and stops the port sending.
       The unit drives none of its outputs
   * - ``err``
     - ``wk_err_if.src``
     - ERR_FC_PROTOCOL, and ERR_UNCORR_INTERNAL on a reservation record fault
   * - ``discard``
     - ``wk_discard_if.src``
     - One pulse per TLP dropped by the MPS check or while the port is
       blocked, with the discard kind of its class

The parameter ``PORT`` (0 to 7) selects the root port.

Credit ledger
-------------

The ledger has six fields, the header and data credits of the posted,
non-posted and completion classes. Each field keeps the spec counters of the
Base Specification, section 2.6.1, and two more registers.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Register
     - Width
     - Contents
   * - ``limit``
     - 8 or 12
     - CREDIT_LIMIT, the last legal value received, modulo the field width
   * - ``consumed``
     - 8 or 12
     - CREDITS_CONSUMED, modulo the field width
   * - ``reserved``
     - 9 or 13
     - Credits reserved by grants whose units have not completed
   * - ``avail``
     - 9 or 13, signed
     - limit - consumed - reserved, kept as a running value

A field never recomputes ``avail`` from the other registers. Each event changes
it by one addition, which keeps one adder level per cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Effect
   * - Reservation (``rsv_valid``, first cell)
     - reserved and avail change by the need in the next cycle
   * - Unit kept (``unit_valid``, not ``unit_drop``)
     - Its need moves from reserved to consumed. avail does not change
   * - Unit kept while ``init_done`` is low
     - Treated as dropped. reserved falls by the need, avail rises by it and
       consumed does not change
   * - Unit dropped, or purged
     - reserved falls by the need and avail rises by it
   * - Killed request dropped by the reader (``refund_valid``)
     - consumed falls by the refund and avail rises by it, in the next cycle
   * - InitFC or UpdateFC (``lim_valid``)
     - limit takes the value and avail rises by the difference, at most 3
       cycles later
   * - TLP above the MPS dropped (refund)
     - consumed falls by the TLP's credits and avail rises by them, unless
       ``init_done`` is low
   * - ``clear``
     - reserved becomes 0 and avail rises by what was reserved
   * - ``init_done`` falls
     - limit, consumed and the infinite flag return to 0, and avail becomes
       minus reserved

A unit is counted as consumed when it completes at the reassembly unit, not
when its last piece reaches the link. While the link is down no unit is
counted, because the flush of the port reset drops every released TLP of the
output before the link can return, and ``consumed`` already restarted from 0
for the next link. Refunds are ignored then for the same reason. From that point it will be sent without
waiting, so the credits are spoken for, and no record per released TLP is
needed. A completed unit reaches the data link layer no sooner than its credits
leave ``reserved``.

An update is legal when the partner's limit minus ``consumed``, modulo the
field width, is at most half the field range (128 header or 2048 data credits).
An illegal update raises ERR_FC_PROTOCOL and is ignored. A value of 0 in
InitFC, reported as ``lim_hdr_inf`` or ``lim_data_inf``, makes the field
infinite until the link goes down, and later updates of that field are
ignored. Reservations of an infinite field are still recorded.

Reservation records
~~~~~~~~~~~~~~~~~~~

The need of a reservation is only known at the grant, and the unit it pays for
completes some timeslots later. The egress therefore keeps, for each input, a
queue of up to eight needs in grant order, filled by the needs of a grant
that are not continuation cells. A grant whose two cells both start units
records two needs in one cycle, and with two such grants in every timeslot
up to six needs of one input wait for their units. A unit event of input i
takes the oldest need of input i.
A purge returns every need of one input, one per cycle, with ``purge_busy``
high until the queue is empty. Returns reach the fields one cycle after the
event. A unit event with an empty queue, or a reservation into a full one,
raises ERR_UNCORR_INTERNAL.

Broadcast
~~~~~~~~~

``avail`` of each class shows the clamped running values, or 0 with the
infinite flag for an infinite field. Nothing is offered while ``init_done`` is
low. ``mps`` follows ``cfg.mps``, and inputs use it to split the TLPs they
write.

Claims
------

For each class, the claim arbiter picks one input from ``claim_req`` by round
robin, starting after the input that held the claim last, and shows it on
``claim_valid`` and ``claim_src``. The claim stands until the claimant reserves
a first cell of that class at this output, drops its request, or the port is
blocked. After a release the arbiter waits one cycle before granting again.

MPS check
---------

Every TLP was split to the port's MPS when it was written into its input's
store, so an ordinary TLP passes the egress unchanged. A TLP with data whose
payload is larger than the port's current MPS (``cfg.mps``, read at its first
beat) can only be one that was queued before software lowered the MPS without
first quiescing the port. It is not sent. The egress takes its beats and drops
them, counts the TLP as a discard of its class, and gives its credits back to
the ledger: one header credit and ceil(Length / 4) data credits of its class,
taken from the header. Those credits had been counted as
consumed when the unit completed, and the partner never receives the TLP, so
the refund keeps ``consumed`` equal to what the partner will count.

The drop raises no error, so the port is not contained. Drops wait in one
8-bit count per class and leave one per cycle as DISCARD_POSTED,
DISCARD_NONPOSTED or DISCARD_COMPLETION pulses. The egress has a discard
source of its own at the containment unit, apart from the data link layer's,
so nothing holds the pulses back. Drops arrive at most one per cycle, except
for the one TLP withdrawn from the output register when the port is blocked,
so the counts are empty a few cycles after the last drop.

Datapath
~~~~~~~~

TLPs enter through a two-beat skid buffer, so ``tlp_in.ready`` is registered.
The check (``wk_tl_egress_mps``) decides on the first beat and copies the beats
of a TLP that passes through a registered output, one beat per cycle when the
data link layer is ready. A dropped TLP takes one beat per cycle from the skid
buffer and sends nothing.

The reassembly unit reads a released TLP one cell per timeslot, which is one
beat per cycle, so once a TLP has started it arrives and leaves without a gap
for as long as the port is unblocked. The data link layer relies on this,
because the link cannot idle inside a packet.

Nullified TLPs
~~~~~~~~~~~~~~

The reassembly unit raises ``nullify`` from the first beat read with an
uncorrectable error to the end of the TLP. At the first such beat the egress
ends the TLP on the link at once, with ``eop`` and ``nullify`` on the next beat
it sends, and discards the rest of the TLP.

A unit that the egress drops or nullifies this way was counted as consumed, but
the partner never counts it, so the partner keeps those credits until the link
is initialized again. The double-bit error that causes it contains the port,
and containment takes the link down, which returns the ledger to the new
InitFC values.

Blocked port
------------

``blocked[PORT]`` is set from step 1 of a containment of the port, and while
its link is down or a port reset flush runs. From the cycle after it rises the
egress offers nothing to the data link layer and takes every beat from the
reassembly unit, one per cycle, so a blocked port never waits for its link.

* A beat that the data link layer has not taken is withdrawn. If the TLP had
  started on the link, the data link layer ends it nullified, as it does for
  any gap inside a packet, or drops it at the link down.
* Every TLP in the skid buffer and the output register, and the rest of a TLP
  caught in the middle, is dropped and counted once as a discard of its class
  when its last beat is dropped. A TLP that the reassembly unit ends with
  ``nullify`` is counted there instead.
* No credits are refunded, since the ledger is cleared at step 3 and restarts
  at the next InitFC.

At most three TLPs are in the egress when the port is blocked, because the
reassembly unit offers nothing new from then on. The reassembly unit drops the
rest at step 3, sends ``clear`` once no cell is on its way, and the ledger
drops every reservation and record. The link is disabled or down at that time,
so ``init_done`` falls and the ledger restarts from the partner's next InitFC.
When another port p is contained, the reassembly unit drops its context of
input p and purges input p's records here.

Verification
------------

The egress is tested in the switch_out testbench together with the crossbar and
the reassembly units (see the reassembly chapter for the test list). The
checks that concern the egress are these.

* Every TLP is compared, header and payload, with what the testbench queued.
  The testbench queues TLPs no larger than the MPS of their output, as the
  inputs cut them, and in ``mps_discard`` also TLPs above it, which must not
  reach the link, must be counted once each at their port in the discard kind
  of their class while ``discard_hold`` is raised at random, must raise no
  error, and must leave the ledger at the partner's initial credits when idle.
* The link partner model counts the credits of every piece it receives and
  fails the test if the egress ever sends beyond the advertised limit.
* When the port is idle, ``reserved`` is 0 in every field and ``avail`` equals
  the partner's initial credits, after more than two wraps of both counter
  widths.
* A reservation made while no other ledger event is pending lowers ``avail`` by
  exactly its need in the next cycle.
* ``wk_tl_egress_field_chk`` asserts that avail + reserved equals limit -
  consumed, modulo the field width, after every cycle without a clear or link
  down, and that reserved never goes below zero.
* ``wk_tl_egress_chk`` asserts output stability under back-pressure, framing,
  that no TLP with data above the port's MPS reaches the link, that a TLP
  arrives from the reassembly unit and leaves toward the data link layer
  without gaps once started, and that a claim keeps its input while it stands.
  While the port is blocked it asserts that nothing is offered to the link and
  that every beat from the reassembly unit is taken.
* In ``link_down`` the link goes down in mid-traffic four times and takes
  nothing until it returns. Every TLP that did not reach the partner is counted
  once, and the ledger equals the partner's new initial credits when idle.

Limits
------

* The egress does not end a TLP it withdraws with a nullified beat of its own.
  The data link layer closes the packet, nullified, when its beats stop
  arriving, and discards it at the link down.
