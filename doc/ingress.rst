Ingress transaction layer
=========================

Each root port has one ``wk_tl_ingress``. It takes the cut-through receive
stream of the port's data link layer, checks and routes every TLP, and passes
it on, still cut-through, to input p of the switch (``wk_voq``). It also keeps
the receive credit ledger of the port, terminates the messages addressed to the
root complex and drives the port's INTx virtual wires. The rules it implements
(checks and their order, routing, message handling, the UR completion, the
advertised credits) are those of the `Interface specification
<interface.rst>`_, sections "Ingress checks", "Routing", "Messages and INTx"
and "Credits advertised by a root port". This chapter describes how they are
built.

The unit is a fixed three-stage pipeline with no back-pressure in either
direction. Every beat reaches ``tlp_out`` exactly three cycles after it was
accepted on ``rx``. The first beat of a TLP holds its whole header (12 or 16
bytes), so every check except the length check is decided from that beat
alone, and the routing decision is ready when the first beat leaves. Only the
length check and the LCRC verdict wait for the last beat.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous block reset
   * - ``rx`` (``wk_tlp_if.dst``)
     - in
     - Receive stream from ``wk_dll``. ``good`` on the last beat is the LCRC
       and sequence verdict. ``ready`` is tied high
   * - ``tlp_out`` (``wk_tlp_if.src``)
     - out
     - Stream into the store of input p. ``good`` on the last beat commits
       the TLP and ``meta`` is valid on that beat. ``ready`` is not used
   * - ``fc`` (``wk_fc_if.ingress``)
     - out
     - CREDITS_ALLOCATED per class and the UpdateFC requests
   * - ``credit_ret`` (``wk_credit_ret_if.ingress``)
     - in
     - Credits of TLPs that left the store or were discarded there
   * - ``route[8]`` (``wk_port_cfg_if.route``)
     - in
     - Windows, bus numbers and Memory Space Enable of every root port
   * - ``cfg`` (``wk_port_cfg_if.port``)
     - in
     - Bus Master Enable, MPS, IDO Completion Enable and Secondary Bus Reset
       of this port. No output of the modport is driven
   * - ``contain`` (``wk_contain_if.unit``)
     - in
     - ``contained[p]`` and ``blocked[p]``. No output is driven
   * - ``err`` (``wk_err_if.src``)
     - out
     - One-cycle error events, with the TLP header where the specification
       logs one
   * - ``intx[3:0]``
     - out
     - INTA to INTD virtual wires of this port
   * - ``msg_dropped``
     - out
     - One-cycle pulse for each message dropped quietly, for the port's
       MSG_DROPPED counter
   * - ``fc_init2``
     - in
     - The port's data link layer is in FC_INIT2

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - A
     - Registers the beat. On a first beat, decodes Fmt and Type into a class
       and kind, computes the expected size, data credits, the MPS and 4 KB
       checks and the byte count of a possible UR completion, and compares the
       address and bus number with every root port's registers. The 44-bit
       prefetchable compare is cut into four 11-bit chunks with greater and
       equal flags
   * - B
     - Joins the chunk flags into window claims, qualified by each port's
       Memory Space Enable, and registers the bus claims (Secondary Bus
       Number not 0)
   * - C
     - Picks the lowest claiming port, decides the verdict of the TLP,
       compares its credit need with the ledger, drives the beat toward the
       store and, on the last beat, the outcome: error event, credit
       settlement, INTx change or UR completion. Its outputs are registered

The receiver overflow test is made in stage C, so the previous TLP's credits
have been settled one cycle before, even when the two TLPs arrive back to
back. The configuration is sampled when the first beat passes, and a later
change does not affect a TLP already inside.

Stream toward the store
-----------------------

A TLP that passes every check decided on its first beat is forwarded beat by
beat. On its last beat ``good`` is the LCRC verdict and the result of the
length check. A TLP that fails any check decided on its first beat, or would
exceed the advertised credits, sends no beat at all. So the store only ever
holds cells of TLPs that fit the credits.

A forwarded TLP that runs past its Length field is cut at the beat that holds
its declared end. That beat goes out with ``eop`` set, ``nbytes`` 16 and
``good`` 0, and the rest of the TLP is dropped. The store therefore never
receives more than the declared size, which is at most 532 bytes. The error, if
the LCRC is good, is raised when the real last beat arrives.

The UR completion for a rejected non-posted request is sent in the slot of the
request's last beat, as a one-beat completion with ``meta.dest`` equal to the
port itself and ``meta.cls`` CLS_CPL. The rejected request sent no beat of its
own, so that slot is always free and no completion queue is needed.

When ``contained[p]`` or Secondary Bus Reset is asserted, or ``blocked[p]``
while the data link layer is not in FC_INIT2, the unit empties its pipeline in
the same cycle. A port in FC_INIT2 is blocked toward the other inputs, but the
TLPs its link delivers then are taken, because the TLP whose good LCRC ends
FC_INIT2 reaches the ingress before the port is in DL_Active. If a forwarded TLP was open toward
the store, one closing beat follows with ``eop`` set and ``good`` 0, so that
the store releases its cells. Nothing else is accepted, no error is raised and
no credit is settled while the port is off. A first beat in the cycle after
the signals drop is taken normally.

Outcome on the last beat
------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 20 10 38

   * - Case, first match
     - Event
     - Header
     - Store and credits
   * - LCRC or sequence verdict bad
     - none
     -
     - Nothing settled. A forwarded TLP ends with ``good`` 0
   * - Fmt and Type undecodable, or a TLP prefix
     - ERR_MALFORMED
     - yes
     - Nothing settled, because the class is unknown
   * - Receiver overflow
     - ERR_RCV_OVERFLOW
     - yes
     - Not forwarded, nothing settled
   * - Malformed (TC, MPS, 4 KB, length, digest on a TLP that its egress
       MPS would split)
     - ERR_MALFORMED
     - yes
     - Credits freed at once
   * - Unsupported request, posted
     - ERR_UNSUPPORTED
     - yes
     - Credits freed at once
   * - Unsupported request, non-posted
     - ERR_UNSUPPORTED
     - yes
     - UR completion sent. Data credits freed at once, the header credit is
       held by the completion
   * - Poisoned, toward a peer or a completion toward the host
     - ERR_POISONED
     - yes
     - Forwarded with ``meta.poisoned`` set
   * - Poisoned write toward the host
     - ERR_POISONED
     - yes
     - Credits freed at once
   * - Poisoned non-posted request toward the host
     - ERR_POISONED
     - yes
     - As an unsupported non-posted request
   * - Completion without destination, or a locked completion
     - ERR_UNEXPECTED_CPL
     - yes
     - Credits freed at once
   * - Terminated message, INTx code
     - none
     -
     - ``intx`` bit set or cleared. Credits freed at once
   * - Terminated message, ERR_COR, ERR_NONFATAL, ERR_FATAL
     - ERR_MSG_COR, ERR_MSG_NONFATAL, ERR_MSG_FATAL
     - no
     - Credits freed at once
   * - Terminated message, quiet code
     - none
     -
     - ``msg_dropped`` pulse. Credits freed at once
   * - Otherwise
     - none
     -
     - Committed. Credits are held until the store returns them

A TLP with an undefined Fmt and Type is reported as malformed before the
overflow test, because its class, and so its credit need, cannot be known.
Error events are registered and appear in the cycle in which the TLP's last
beat, or its UR completion, appears on ``tlp_out``. Only one event can occur
per cycle. ``intx`` is cleared while the port is off.

Meta sideband
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``dest``
     - Destination port, 8 for the host
   * - ``cls``
     - Class of the TLP
   * - ``ro``, ``ido``
     - Attribute bits of the header. For a UR completion, RO of the request
       and IDO of the request when IDO Completion Enable is set
   * - ``relaxed_cpl``
     - Set for a completion without data and with status SC, which can only
       complete an I/O or configuration write. For a UR completion, set when
       the request was an I/O or configuration write
   * - ``order_id``
     - Requester ID of a request or message, completer ID of a completion
   * - ``split``
     - MPS_128, with no user
   * - ``poisoned``
     - EP bit of the header

Credit ledger
-------------

For each class the ledger keeps two counters, in header credits and 16-byte
data credits. Allocated is CREDITS_ALLOCATED of the Base Specification,
section 2.6.1, driven on ``fc.adv_hdr`` and ``fc.adv_data`` modulo 2^8 and
2^12. Room is the part of it that the partner may still use, that is
allocated minus received. The overflow test fails when header room is 0 or
the TLP's data credits exceed the data room. A committed TLP takes its credits
from room. A return from the store adds to both counters. A TLP that is
discarded after a good LCRC frees its credits at once, which adds to allocated
only, because the partner has used them. Both counters return to their
initial values while the port is off, and returns are ignored then, because
the store of input p is reinitialized during the same time.

UpdateFC requests
~~~~~~~~~~~~~~~~~

``fc.adv_update[c]`` is a one-cycle request for an UpdateFC of class c with
the allocated values of the time it is sent. Credits freed since the last
request of the class are counted as pending, and a request is made as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Request
   * - Pending credits reach an eighth of the advertisement in header or data
     - In the next cycle
   * - Credits are pending and the room before them was 0 headers, or below
       32 data credits (2 for non-posted), so the partner may be stalled
     - In the next cycle
   * - Credits are pending
     - At most 33 cycles after the first of them
   * - Every 2048 cycles, whether or not credits are pending
     - For all three classes at once

Requests are made only while ``fc.init_done`` is set. The periodic request
covers the specification's rule that each class is advertised at least once
every 4096 cycles in DL_Active.

Store pools
~~~~~~~~~~~

The advertised credits (``ADV_*`` in ``wk_pkg``) are sized so that every
sequence of TLPs that they allow fits its pool of the 512-cell store after the
input has split it to the egress MPS and rounded each piece up to whole 64-byte
cells. The interface specification gives the rule (Credits advertised by a
root port). The worst cases were found by an exhaustive search over payload
sizes, start addresses, header sizes, MPS and RCB.

.. list-table::
   :header-rows: 1

   * - Class
     - Headers
     - Data
     - Worst case, cells
     - Pool, cells
   * - Posted
     - 64
     - 320
     - 205
     - 216
   * - Non-posted
     - 64
     - 32
     - 64
     - 80
   * - Completion
     - 64
     - 320
     - 205
     - 216

Every non-posted request takes one cell (at most 16 bytes of header, 32 of
payload and 4 of digest). A UR completion that replaces a rejected request
holds that request's header credit, so it stays within the non-posted pool.
The only forwarded non-posted requests are memory reads, so non-posted data
credits are always freed at once.

Assumptions on the store
~~~~~~~~~~~~~~~~~~~~~~~~

The ledger is correct only if ``wk_voq`` keeps to these rules:

* A return is made only for a TLP that was committed (``good`` 1 on its last
  beat). A TLP that ended with ``good`` 0 has been settled by the ingress.
* A completion whose ``meta.dest`` is the input's own port is a UR completion
  made by the ingress. Its return is made as class CLS_NP with 1 header credit
  and 0 data credits, the same as a request turned into a UR completion by a
  flush.
* Every other return carries the class, 1 header credit per TLP and the data
  credits of the TLP's Length field.
* While ``blocked[p]`` is high, input p is reinitialized, and no return for a
  TLP received before that is made after ``blocked[p]`` drops.

Verification
------------

The ingress bench (``make test-ingress``) drives one ``wk_tl_ingress`` (port
5) with TLPs built in the header layout of cocotbext-pcie's ``Tlp`` class, with
random gaps between and inside TLPs. A reference model written from the
Interface specification predicts, for every TLP, what reaches the store with
which sideband, the error event and header, the INTx and dropped-message
effects and the credit settlement. A model of the store returns credits of
committed TLPs after a random delay, sometimes folding two returns into one.
The bound checker ``wk_tl_ingress_chk`` checks the framing of both streams, the
largest TLP toward the store, the UR completion shape, silence while the port
is off, one event at a time and the ledger bounds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``route_window``
     - Memory windows and prefetchable windows at their edges and in each
       compare chunk, Memory Space Enable of a peer and of the port itself,
       overlapping windows, empty windows, 64-bit addresses, digests,
       address-routed messages, Bus Master Enable clear
   * - ``route_id``
     - Completions and ID-routed messages by bus number, requester ID 0000h,
       a secondary bus of 0, overlapping bus ranges with and without the port
       itself, locked completions, ``relaxed_cpl``
   * - ``malformed``
     - Undefined Fmt and Type, TLP prefix, TC, payload and digest against
       Length, payload above each MPS, 4 KB crossing, writes and completions
       with a digest toward peer ports at a smaller MPS
   * - ``unsupported``
     - I/O, locked reads, AtomicOps, configuration requests, own window,
       unsupported messages, Bus Master Enable clear, UR completion bytes for
       many byte enable and length cases
   * - ``messages``
     - INTx assert and deassert, error messages without header, quiet codes,
       reserved routings
   * - ``err_fatal_codes``
     - ERR_FATAL as 32h and as 33h on every terminating routing, with and
       without data, raises ERR_MSG_FATAL without a header
   * - ``poisoned``
     - Poisoned TLPs toward peers and the host in every class
   * - ``lcrc``
     - Random TLPs, half with a bad LCRC, leave no error and no credit
   * - ``overflow``
     - Each class filled to its advertisement without returns, then one TLP
       more, also a malformed one, then recovery
   * - ``credits``
     - Long random traffic with slow returns. The advertisement ends at the
       initial value plus all credits used, and every freed credit is
       requested in an UpdateFC within 36 cycles
   * - ``contain``
     - Containment, link down and Secondary Bus Reset in mid-TLP and before
       the first beat leaves, ledger and INTx reset, a TLP in the first cycle
       after release
   * - ``fc_init2``
     - With ``blocked[p]`` high in FC_INIT2, writes and a read from the link
       reach the store, and traffic continues once the port is in DL_Active
   * - ``reset``
     - Block reset in mid-TLP and a TLP in the first cycle after it
   * - ``random``
     - Ten rounds of random configuration and random traffic of every kind,
       with damage and bad LCRCs
   * - ``back_to_back``
     - 800 TLPs, most of them one beat long, each starting in the cycle after
       the previous end beat, as the data link layer may deliver them
