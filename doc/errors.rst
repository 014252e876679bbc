Errors and containment
======================

Each root port records its errors in the vendor-specific extended capability
of its configuration space (see `Interface specification <interface.rst>`_ for
the register offsets). Each error class has a status bit, a mask bit, and for
uncorrectable classes a severity bit and a containment enable. An unmasked
uncorrectable error whose containment is enabled contains the port. The port
stops, everything held for or from it is flushed, and each request that was
waiting on it is answered. The port then stays disabled until software
releases it. The host port has no containment. Its errors are reported through the
block registers.

Error classes
-------------

The bit of a class is its position in ``wk_err_e``, and the same position is
used in ERR_STATUS, ERR_MASK, ERR_SEVERITY and CONTAIN_ENABLE. Bits 6, 7, 22
and 23 are reserved and read 0. Severity 1 means fatal. The last column says
whether the header log captures the TLP header of the error.

.. list-table::
   :header-rows: 1
   :widths: 5 22 8 8 8 41 8

   * - Bit
     - Class
     - Severity
     - Contain
     - Kind
     - Detected when
     - Header
   * - 0
     - ERR_BAD_TLP
     - 
     - 
     - Cor
     - A TLP arrives with a bad LCRC or an unexpected sequence number
     - No
   * - 1
     - ERR_BAD_DLLP
     - 
     - 
     - Cor
     - A DLLP arrives with a bad CRC or a length other than 6 bytes
     - No
   * - 2
     - ERR_REPLAY_ROLLOVER
     - 
     - 
     - Cor
     - REPLAY_NUM rolls over
     - No
   * - 3
     - ERR_REPLAY_TIMEOUT
     - 
     - 
     - Cor
     - The replay timer expires
     - No
   * - 4
     - ERR_CORR_INTERNAL
     - 
     - 
     - Cor
     - A single-bit error is corrected in a memory of the port, or a TMR group
       of the port disagrees
     - No
   * - 5
     - ERR_MSG_COR
     - 
     - 
     - Cor
     - An ERR_COR message arrives from below the port
     - No
   * - 8
     - ERR_DL_PROTOCOL
     - 1
     - 1
     - Unc
     - An Ack or Nak fails the validity test
     - No
   * - 9
     - ERR_SURPRISE_DOWN
     - 1
     - 0
     - Unc
     - ``link_up`` falls in DL_Active while ``link_disable`` is low
     - No
   * - 10
     - ERR_POISONED
     - 0
     - 0
     - Unc
     - A poisoned TLP arrives from the port
     - Yes
   * - 11
     - ERR_FC_PROTOCOL
     - 1
     - 1
     - Unc
     - An UpdateFC would grant more than half the credit field range
     - No
   * - 12
     - ERR_CPL_TIMEOUT
     - 0
     - 0
     - Unc
     - A host request sent to the port times out
     - No
   * - 13
     - ERR_COMPLETER_ABORT
     - 0
     - 0
     - Unc
     - The host port answers a DMA read from the port with a CA completion
     - Yes
   * - 14
     - ERR_UNEXPECTED_CPL
     - 0
     - 0
     - Unc
     - A completion from the port matches no request
     - Yes
   * - 15
     - ERR_RCV_OVERFLOW
     - 1
     - 1
     - Unc
     - A TLP from the port exceeds the credits the port advertised
     - Yes
   * - 16
     - ERR_MALFORMED
     - 1
     - 1
     - Unc
     - A TLP from the port is malformed, including a write or completion with
       a digest that its egress MPS would split
     - Yes
   * - 17
     - ERR_UNSUPPORTED
     - 0
     - 0
     - Unc
     - A TLP from the port is an unsupported request
     - Yes
   * - 18
     - ERR_UNCORR_INTERNAL
     - 1
     - 1
     - Unc
     - A double-bit error is found in a memory of the port
     - No
   * - 19
     - ERR_CREDIT_STALL
     - 1
     - 1
     - Unc
     - A head TLP has waited STALL_LIMIT timeslots for the port's credits
     - No
   * - 20
     - ERR_MSG_NONFATAL
     - 0
     - 0
     - Unc
     - An ERR_NONFATAL message arrives from below the port
     - No
   * - 21
     - ERR_MSG_FATAL
     - 1
     - 1
     - Unc
     - An ERR_FATAL message arrives from below the port
     - No

The Severity and Contain columns are the reset values of ERR_SEVERITY
(002D_8B00h) and CONTAIN_ENABLE (002D_8900h). Bits 0 to 5 are the correctable
classes (``ERR_CORRECTABLE_MASK``). Their severity and containment bits read 0.
The memories of a root port are its replay buffer, the input store of its port
number with the queue memories, and the reassembly pool of its port number.
Its TMR groups are its three sequence numbers and its contained state.

Recording and reporting
-----------------------

When an error of class c is detected at root port p, the following happens in
order.

#. The Device Status bit of its kind is set, whether or not the class is
   masked. That is Correctable Error Detected for a correctable class, Fatal
   or Non-Fatal Error Detected for an uncorrectable class according to its
   severity, and also Unsupported Request Detected for ERR_UNSUPPORTED.
#. If ERR_MASK bit c is set, nothing further happens.
#. ERR_STATUS bit c is set.
#. For an uncorrectable class, if VALID of HDR_LOG_STATUS is clear, the header
   log takes the error. FIRST_ERROR becomes c, HAS_HEADER tells whether the
   class carries a header, HDR_LOG0 to HDR_LOG3 take the first 16 bytes of the
   TLP (zero without a header or for a 12-byte header's last DW), and VALID is
   set. The log is kept until software writes 1 to VALID.
#. The error is reported when its Device Control enable is set, which is
   bit 0 for a correctable class, bit 1 for a non-fatal and bit 2 for a fatal class, and
   bit 3 instead for ERR_UNSUPPORTED. The message classes ERR_MSG_COR,
   ERR_MSG_NONFATAL and ERR_MSG_FATAL are always reported. A reported error
   sets PORT_ERROR bit p of INT_STATUS when Root Control enables its kind
   (bit 0 correctable, bit 1 non-fatal, bit 2 fatal).
#. For an uncorrectable class with CONTAIN_ENABLE bit c set, the port is
   contained, unless it is contained already.

When several errors of one port are detected in the same cycle, each is
recorded, and the lowest-numbered uncorrectable class among them is the one the
header log and the containment REASON take.

Containment sequence
--------------------

A port is contained by an unmasked uncorrectable error whose containment is
enabled, or by software writing 1 to TRIGGER in CONTAIN_CONTROL. REASON in
CONTAIN_STATUS records the class, or 1Fh for TRIGGER. The sequence meets the
core clock without a multicycle path, each step being a handshake with the
units that take part. STEP in CONTAIN_STATUS shows the step in progress
(``wk_contain_step_e``) and SEQUENCE_ACTIVE is set until step 5 ends.

#. **Stop.** Within 8 cycles of the detection the contained state is set,
   CONTAINED reads 1 and ``link_disable`` rises. From then on the port takes
   nothing from its link and starts no packet. A packet whose transmission has
   started is abandoned. ``tx_valid`` may fall before its last beat, and the
   physical layer drops the partial packet, as it does at any link down. The
   port's blocked state has two halves. Nothing is granted toward output p
   until the port is released, and nothing is granted from input p until
   step 2 has ended.
#. **Flush the inputs.** Input p discards everything it holds by
   reinitializing its queues. The other root port inputs flush their queues
   toward port p. Posted TLPs and completions are discarded and counted, and
   each non-posted request is turned into a UR completion that goes back to
   its requester through the requester's port. The host input discards its
   requests toward port p and counts them. Host requests are answered only in
   step 4. When the step ends, input p forwards again, although its link stays
   closed.
#. **Flush the outputs.** The step starts no earlier than 64 cycles after
   step 2 began, so every cell granted toward port p before step 1 has been
   reassembled and its request has reached the forwarded-request table. Each
   output drops the partial TLPs it was assembling from input p. Output p
   drops all partial and released TLPs.
   Each dropped TLP is counted, and its reserved credits and pool cells are
   returned. The credit ledger of the link partner of port p is cleared.
#. **End the requests.** The completion tracker ends each host request
   outstanding to port p with an error response (SLVERR with all-ones data
   for a memory read, all ones for a configuration read, SLVERR for a
   configuration write), and each tag's generation advances (STEP reads
   TAGS). The forwarded-request table of port p is then answered (STEP reads
   ANSWER). Each entry becomes a UR completion from port p, with the Byte Count and Lower
   Address still expected, which enters input p and is routed to its
   requester like any completion. An orphaned entry (see `Port reset`_) is
   freed without a completion. Each entry is counted once in
   DISCARD_NONPOSTED of port p, whether or not it was answered, and the
   table is left empty.
#. **Notify.** The discard counters hold their final values, PORT_CONTAINED
   bit p of INT_STATUS is set, and when MSI Enable and Bus Master Enable of
   port p are set its MSI is written through the AXI manager. SEQUENCE_ACTIVE
   clears and STEP reads ``CONTAIN_HELD``.

Steps 2 to 4 are carried out by four stages (FLUSH, REASM, TAGS and ANSWER),
and step 5 by a fifth (LOG). Each stage serves one port at a time, and the
sequences of different ports overlap, so a port waits only while another port
holds the stage it needs next. Ports waiting for a stage are served in turn.
Every stage except LOG has a bound in cycles (see `Containment unit
<contain.rst>`_), after which it ends whatever its units answer, and the
reassembly stage is forced before it ends. Steps 2 to 4 of a port therefore
end within 6,088 cycles of its first stage when no other port is being
flushed, and within 48,704 cycles in any case. Step 5 waits only for the AXI
manager to take the MSI.

A stage that reaches its bound is logged in CONTAIN_STATUS of the port:
FORCED has one bit per stage, and INCOMPLETE tells that a unit had not
finished when its stage ended, in which case some TLPs toward the port may
not have been discarded and counted and some requests may be left to the
requesters' own completion timeout. Both stay until the next sequence of the
port starts. Neither is set in normal operation.

The port then stays contained. Its errors are still recorded, but no second
sequence starts, and TRIGGER is ignored. Requests that reach the port are
answered as for a blocked port (see the resets section of the interface
specification). The answers of step 4 leave input p while the port is
contained. They need only the requesters' completion credits, and the
sequence does not wait for them to leave. They took no credits of the port's
link partner, so the completion header credits that they free are never
advertised to it, even when its link has returned before they leave.

Software releases the port by writing 1 to CONTAINED while SEQUENCE_ACTIVE is
0. A write while the sequence runs is ignored. On release the contained state
clears and ``link_disable`` falls, unless Link Disable or Secondary Bus Reset
holds it, and the port trains and initializes flow control as after any link
down. Release clears neither ERR_STATUS nor the header log.

The contained state of each port is a triplicated register. An upset in one
copy is outvoted and resynchronized on the next cycle and is logged as an
UPSET_CONTAIN disagreement, so an upset can neither contain nor release a
port.

Port reset
----------

A link down (``link_up`` falls) and a hot reset (Secondary Bus Reset set) run
steps 2 to 4 for the port without setting the contained state, without the MSI
and without PORT_CONTAINED. The forwarded-request table is answered in the same
way. SEQUENCE_ACTIVE and STEP show the flush while it
runs, and CONTAINED stays 0. The port leaves DL_Inactive only after its flush
has ended. A link down of a port that is already contained adds nothing, and a
containment that starts during a port reset flush sets the contained state at
once and lets the flush in progress finish once before step 5.

A block reset runs no port reset, because it clears every queue and table
itself. If the ``link_up`` of a port falls only after initialization has
ended, while ``link_disable`` is still held high after the reset, the port
reset runs once and finds nothing to discard.

A port reset or containment of port q leaves the peer requests that q's old
link sent without a requester. The entry of such a request in the
forwarded-request table of the port p it was sent to stays until its final
completion or its age frees it, but it is marked orphaned, and a later step 4
of port p frees it without a UR completion, because that completion would reach
q's new link as an unexpected completion for a request its device never sent.
Host requests are not in the tables and are not affected. Each table takes the flush
state of every root port (``flushing`` of `Containment unit <contain.rst>`_,
high from step 1, the link down or the hot reset until step 4 of q has ended)
as the level of that requester, and an entry from input q that is held, or
written, while the level of q is high is orphaned. No request of the old link
can be entered after the level falls, because input q discards what it holds
in step 2 and the level falls only after step 3 of q, which starts at least 64
cycles after step 2 began, when every cell granted from input q before step 1
has been reassembled, and no request of the new link can be entered before it
falls, because the data link layer of port q stays in DL_Inactive until then.

The level and the mark are each registered. An entry held in the cycle the
level rises is orphaned two cycles later, and the entry of a request that
arrives in the cycle after one in which the level was high is orphaned from
the first cycle it is valid. A UR
completion that leaves the table in those two cycles enters input p while
port q is blocked, so input p discards it and counts it at port q. A completion that the device behind port p sends
for an orphaned entry still goes to port q like any completion, as in a PCI
Express switch, and frees the entry. It is discarded and counted at port q
while q is blocked, and reaches the new link otherwise.

Credit stall and forwarded requests
-----------------------------------

ERR_CREDIT_STALL (see the credit stall rule in the interface specification)
has containment enabled at reset. It contains the stalled port, and steps 2
and 3 flush the TLPs queued toward it, so a partner that stops returning
credits frees the host input and the AXI subordinate instead of holding them.
When its containment is disabled the error is only recorded and the TLPs wait.

Non-posted requests that peer ports sent toward a port before its containment
get one answer each. A request still queued at its input is turned into a UR
completion in step 2. A request granted toward the port is in the port's
forwarded-request table from the cycle its cell reaches output p, whether
output p then sends it, holds it or drops it in step 3. It is answered in
step 4 unless every cell of its final completion has left input p first. A
final completion that is still queued in input p at step 2, or has only
part of its cells across, is discarded, and its request is answered in
step 4. A request whose requester's port was reset or contained after the
request left it is not answered in step 4 (see `Port reset`_). Its entry is
freed and counted like an answer.

Discard counting
----------------

A TLP that the block drops without delivering it is counted once, in the
counter named below. Ingress check failures are reported as errors (see the
ingress checks of the interface specification) and are not counted here.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - TLP dropped
     - Counted in
   * - Held at input p, or being assembled from input p at any output, when
       port p is contained or reset
     - DISCARD_POSTED, DISCARD_NONPOSTED or DISCARD_COMPLETION of port p, by
       class
   * - Held toward port p at any input, or partial or released at output p,
       when port p is contained or reset. Non-posted requests turned into UR
       completions are included
     - The same counters of port p, by class
   * - Answered from the forwarded-request table of port p in step 4, or
       freed there without an answer because it is orphaned
     - DISCARD_NONPOSTED of port p
   * - Reaching port p while it is blocked, including each memory write of
       a CPU burst that the host bridge decoded for port p while it was
       blocked
     - The same counters of port p, by class
   * - Holding a sequence number and unacknowledged at port p when it
       enters DL_Inactive, transmitted whole or not. They are counted
       together, before the port reset or containment sequence of that entry
       ends
     - DISCARD_REPLAY of port p
   * - Discarded at reassembly or nullified because of a double-bit error in a
       memory of root port p
     - DISCARD_UNCORRECTABLE of port p
   * - Message dropped quietly at port p
     - MSG_DROPPED of port p
   * - Host request not carried out because its tag ended before it left the
       host input. CPU writes are never counted here
     - HOST_DISCARDS
   * - Discarded because of a double-bit error in a memory of the host port
     - HOST_UNCORRECTABLE

Memory errors and upsets
------------------------

All SRAMs are protected by SECDED in 64-bit lanes. Single-bit errors are
corrected on each read, and the scrubber writes the corrected word back.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Single-bit error, any memory
     - Data delivered corrected. ECC_CORRECTED and ECC_LAST are updated.
       ERR_CORR_INTERNAL is raised at the owning root port
   * - Double-bit error in a replay read of port p
     - The TLP is nullified. ERR_UNCORR_INTERNAL at port p
   * - Double-bit error in a cell of input p, or in its queue memories
     - The TLP with the flagged beat is discarded at reassembly and never
       delivered. ERR_UNCORR_INTERNAL at port p
   * - Double-bit error in the pool of output p
     - The TLP is discarded, or nullified if its transmission has started.
       ERR_UNCORR_INTERNAL at port p
   * - Double-bit error in a memory of the host port (input 8 store and queue
       memories, output 8 pool, read buffer)
     - The TLP is discarded. The host request it belongs to ends in error, no
       later than its timeout. HOST_ERROR is set in INT_STATUS
   * - Double-bit error found by the scrubber
     - As for a functional read of that memory, and SCRUB_UNCORRECTABLE is
       set in INT_STATUS. A word that keeps the error is reported on the
       first pass that finds it only
   * - TMR disagreement
     - The outvoted copy is resynchronized on the next cycle. UPSET_STATUS,
       UPSET_COUNT and UPSET_LAST are updated and UPSET is set in INT_STATUS.
       ERR_CORR_INTERNAL is raised at the port that owns the group

A double-bit error never lets a corrupted TLP leave the block. The counts and
ECC_LAST are in the block registers. ECC_UNCORRECTABLE counts every functional
read that finds a double-bit error, and each double-bit error that the
scrubber finds once, however many passes find it again. This holds for up to
four such words per memory. Further words of the same memory are counted on
every pass until one of the four is written (see Logging in
`Scrubber <scrub.rst>`_).
