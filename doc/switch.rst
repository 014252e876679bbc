Cell switching: VOQ store and ordering engine
=============================================

Each of the nine inputs of the crossbar has one ``wk_voq``. It writes the
TLPs of its input into a 512-cell store as they arrive, queues each TLP that
passes its checks in one of 27 sub-queues (nine VOQs, each with a posted, a
non-posted and a completion sub-queue), shows the scheduler one head per VOQ
and sends the granted cells to the crossbar. Its ordering engine ``wk_order``
decides which sub-queue head each VOQ shows. Input 8 is the host input and the
others belong to root ports 0 to 7.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous active-low reset
   * - ``tlp_in``
     - ``wk_tlp_if.dst``
     - TLPs from the ingress (inputs 0 to 7) or the host bridge (input 8)
   * - ``sched``
     - ``wk_sched_if.voq``
     - Weight, need and second-cell need per VOQ out, grant, ``grant_two``
       and phase in
   * - ``credit[9]``
     - ``wk_credit_if.input_side``
     - Credits, MPS, pool space, port state and claims of each output, and
       this input's claim requests
   * - ``cell_out``
     - ``wk_cell_if.src``
     - Granted cells toward the crossbar, the second cell of a grant on lane 1
   * - ``depart``
     - ``wk_depart_if.voq``
     - Departure check of host requests, reinitialization (``purge``) and
       ``empty`` toward the completion tracker (input 8 only)
   * - ``credit_ret``
     - ``wk_credit_ret_if.voq``
     - Credits of TLPs that left or were discarded, toward the ingress
   * - ``contain``
     - ``wk_contain_if.unit``
     - Flush requests and blocked ports in, ``flush_done[INPUT]`` and
       ``discard_pulse[INPUT]`` out
   * - ``discard``
     - ``wk_discard_if.src``
     - One event per discarded TLP, with the blocked port and the class
   * - ``scrub[5]``
     - ``wk_scrub_if.ram``
     - Scrub ports of bank 0, bank 1, free list, links and descriptors
   * - ``err``
     - ``wk_err_if.src``
     - ERR_UNCORR_INTERNAL on a double-bit error in any functional read
   * - ``blk``
     - ``wk_blk_cfg_if.unit``
     - CLAIM_WAIT and STALL_LIMIT, in timeslots
   * - ``route[8]``
     - ``wk_port_cfg_if.route``
     - Read completion boundary (``rcb_128``) of each root port, used to
       split completions, and IDO Completion Enable (``ido_cpl_en``) of this
       input's port
   * - ``stall_event[8]``
     - out
     - One-cycle pulse per root port whose credits stalled a head for
       STALL_LIMIT timeslots
   * - ``cpl_drop``, ``cpl_keep``, ``cpl_hdr``, ``cpl_dest``
     - out
     - A completion discarded at its verdict or left without a cell
       (``cpl_drop``), or queued (``cpl_keep``), in its commit cycle, with its
       first beat and its output, for the forwarded-request table of this
       input's port. The pieces of a split completion show the header of the
       last piece
   * - ``flushed_valid``, ``flushed_port``
     - out
     - One-cycle pulse when a flush toward another port has discarded
       everything queued toward it, and that port

Store organization
------------------

A cell is 64 bytes in four beats. Bank 0 holds beats 0 and 1 of every cell and
bank 1 holds beats 2 and 3. The queue state lives in three more memories and in
registers per sub-queue. Every memory is a ``wk_ecc_ram`` with SECDED in
64-bit lanes, and each has its own scrub port.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Memory
     - Words x bits
     - Content
   * - Bank 0, bank 1
     - 512 x 256
     - Two beats of a cell per word
   * - Links
     - 512 x 64
     - Next cell of a TLP of more than one cell (9 bits used)
   * - Descriptors
     - 512 x 128
     - One unit descriptor (123 bits used)
   * - Free list
     - 128 x 64
     - A stack of free cells, four per word (36 bits used)

A sub-queue holds units. A unit is either one TLP of five beats or more, or
one piece of a split TLP, in cells of its own (up to 9), or one cell of one to
four whole TLPs of four beats or fewer. The unit descriptor holds its first and
last cell and cell count, the beat pattern of its last cell (valid, start, end
and byte count of each beat), its ordering fields (posted stamp, arrival, RO or
relaxed completion, IDO and ID hash), its credit need, and what the ingress is
to get back (class, header and data credits). The posted stamp of a posted unit
is replaced by the ID hashes of its TLPs. The need is kept once for each MPS
for the ordering engine, and the copies are equal, because no TLP in the store
is larger than the MPS its egress had when it was written.

Each sub-queue has registers for its head unit and its tail unit and a unit
count. The descriptor of a unit is written only when the unit stops being the
tail, at the address of the last cell of the unit before it (its anchor). The
successor of a head is therefore found from the head's own last cell, and no
link or free-list access is needed between units. A unit that is both head
and tail lives in both register sets.

Each VOQ has a successor register. While the VOQ's selected sub-queue holds
three units or more, the successor of its head is read ahead from the
descriptor memory, so a head that leaves is replaced in the grant cycle and a
deep queue sends one cell every timeslot. A head with no successor ready is
loaded from the descriptor memory and misses one timeslot.

Ingress write path
------------------

At a root-port input the beats first pass a 32-beat skid queue, because the
ingress has no back-pressure and a split TLP takes more cycles of the write
path than it has beats (see `Splitting on entry`_). The queue keeps the beat
data and its sideband in two arrays that move together, so that neither
exceeds the synthesis flow's 4,096-bit limit for a memory that is not a macro.
At the host input ``ready`` holds the host bridge back instead.

The first four beats of every TLP go to a four-beat staging register. A TLP
that ends within them is small and waits there for its verdict. A TLP whose
fourth beat is not its last is long. Its first cell is allocated at that beat
and written from the staging register, and each later cell is allocated at its
first beat and written as its beats arrive (cut-through). The link from the
previous cell is written behind the beats. A long TLP that ends bad, or one
that is discarded, keeps its cells for the next TLP, so a rejected TLP of up to
nine cells gives them back without touching the free list.

The verdict is taken from the last beat.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Last beat
     - Outcome
   * - ``good`` = 0
     - Dropped, nothing returned or counted
   * - Destination blocked, non-posted, input 0 to 7
     - Turned into a UR completion toward this input's own port, see below
   * - Destination blocked, any other TLP
     - Discarded, credits returned, counted
   * - Otherwise
     - Committed, packed or queued as a new unit

Every completion is reported to the forwarded-request table of this input's
port at its commit, on ``cpl_drop`` when it is discarded or finds no cell for
a new unit and on ``cpl_keep`` when it is queued. Together with
``flushed_valid``, this lets the table free the entry of a request whose
final completion the input discards for a blocked port.

The commit decision is taken in the cycle after the last beat. A small TLP is
packed into the tail cell of its sub-queue when the rules below allow,
otherwise it takes a new cell. Bank words go through a three-entry write
queue per bank. Two entries are not enough with two-cell grants. A small TLP
of three or four beats and a one-beat TLP behind it commit in consecutive
cycles, and the next one-beat TLP two cycles later, so bank 0 can receive
words in phases 0, 1 and 3 while the crossbar reads it in phases 1 and 2.
The depth comes from this analysis and is checked, not proven, by an assertion
that no write queue is pushed while full, under random small TLPs with
two-cell grants (voq test ``two_cell_pack_random``), and with a one-beat TLP
in a new cell every two cycles, the fastest that the receive stream carries
them (voq test ``one_beat_fresh_cells``).

The host input admits at most one new TLP every two cycles, drops ``ready``
for a cycle after a one-beat TLP, and admits a new TLP only while at least 14
cells are free (the cells of the largest split TLP and one more). Root-port
inputs keep ``ready`` high while the skid queue has room and rely on the
ingress credits. The UR answers of a port's forwarded-request table enter its
input while the port is blocked and its link is closed. They wait for
``ready`` and can fill the skid queue. The write path never starts a TLP in
the cycle after another one started, even when the skid queue holds them back
to back.

A one-beat TLP therefore costs the write path two cycles. The receive stream
also takes at least two cycles for it, because its packet of 18 bytes or more
fills two beats, so unsplit traffic from the link leaves at most two beats in
the skid queue by the cycle accounting of the data link layer and the write
path (voq test ``one_beat_then_two``). A Gen3 x4 link sends a 12-byte TLP in
1.95 cycles. The physical layer holds the link data that the stream leaves
behind (interface specification, Receive and transmit streams), and the write
path would fall behind a stream that carried such TLPs at the link rate (voq
test ``link_rate_12_byte``).

Splitting on entry
------------------

``wk_voq_split`` sits in front of the write path. It reads the destination
from the first beat's sideband and the MPS of that output from its credit
interface. A memory write or completion with data, without a digest, whose
payload is larger than that MPS is cut into pieces by the rules of the
interface specification, and every other TLP passes with no added cycle. The
splitter keeps the original header, a 16-DW ring for the payload, and the
length, address, byte enables, byte count and Lower Address of the piece being
sent. It sends each piece's rewritten header as a beat of its own (with the
first payload DW in it when the header has three DWs) and then the piece's
payload shifted to follow the header. It takes a beat while the ring holds 12
DWs or fewer, so at every piece alignment it can take a beat and send a whole
beat in the same cycle. The first piece is planned from the header beat as it
is taken, and that beat is taken even in a cycle in which the write path takes
none, because nothing leaves with it. The last beat of the last piece waits
for the original's last beat, which carries the verdict, and the splitter
takes no beat of the next TLP until that beat has left.

Every piece is written like a long TLP, in cells of its own from its first
beat on, even a piece of one beat, so a piece never shares a cell. The write
path keeps a record of each piece (cells, first and last cell, last-cell beat
pattern, its own data credits) until the verdict. A good TLP then commits its
pieces one per cycle, in order, as units of their own. The beats of the next
TLP are written meanwhile, and only a last beat waits until the last piece has
committed, because a last beat commits a TLP or records a piece itself. The
last piece carries the header credit and all
the data credits that the ingress charged for the TLP, and the other pieces
return nothing, so the ingress gets back exactly what it gave, and it gets it
only when every cell of the TLP has left. A TLP that ends bad or is discarded
keeps its cells for the next TLP, as any long TLP does, and returns its
credits once. Each piece counts as one TLP for ordering, for discard counting
and for the posted counts of its VOQ.

The pieces of one TLP take at most 13 cells (a 512-byte write with a four-DW
header that starts 4 bytes past a 128-byte boundary, cut at MPS 128), and the
spare cell list holds 13 cells. That write arrives as 33 beats and leaves the
splitter as 38 beats, 39 cycles of the write path with its header beat. At
Gen3 x4 the link delivers at most 10.26 bytes per cycle, so
the 528 bytes of the TLP with 8 bytes of framing take at least 52 cycles to
arrive. Its 13 cells put 13 words into bank 0 and 8 into bank 1 over those 52
cycles, one cell per timeslot, within the write cycles of each bank. The
highest rate comes from a shorter TLP. A 132-byte write with a four-DW header
that starts 4 bytes before a boundary takes four cells and arrives in 15.2
cycles, 0.26 cells per cycle. An unsplit 68-byte TLP already reaches the same
rate (two cells in 7.4 cycles). Both are a few percent above one cell per
timeslot and stay within the cycles that each bank has for writes.

In a stream of split TLPs the write path spends one cycle on the header beat
of each TLP and one on each beat that the splitter sends, which is a header
beat and the payload beats of every piece. A piece of one beat (a three-DW
header with one DW of payload) is followed by a cycle without a beat, as any
one-beat TLP is, and the first last beat of the next TLP waits while the
pieces commit. The shortest TLPs that split into three pieces come closest to
the link rate. A write of 140 bytes with a three-DW header that starts 4 bytes
before a 128-byte boundary (pieces of 4, 128 and 8 bytes) takes 15 cycles of
the write path and 15.6 cycles of link time (160 bytes with its framing), and
a write of 136 bytes with a four-DW header at the same offset takes 14 cycles
against 15.6. Larger TLPs add a header beat for every 128 bytes, which the link
takes 12.5 cycles to deliver, and completions split no worse than writes with
a three-DW header, because their first piece ends at a completion boundary.
The split path therefore needs fewer cycles than the link for every TLP of a
stream, and at the link rate the skid queue holds only the beats that arrive
while the splitter sends header beats within one TLP. The same holds when
split TLPs alternate with short unsplit ones, which wait for the pieces to
commit but take fewer cycles than the link needs for them. The voq tests
``split_stream_link`` and ``split_stream_sweep`` send such streams at the
Gen3 x4 rate.

The receive stream can also run ahead of the link for a while. A run of DLLPs
or 12-byte TLPs takes more stream cycles than link time, so the physical layer
holds up to 384 bytes of link data behind the stream and then presents the
TLPs that follow one beat per cycle until it has caught up (interface
specification, Receive and transmit streams). A TLP of N beats whose packet
fills P beats and takes B bytes of link time with its framing lowers that
hold by B - 10.26 P bytes while it is presented at one beat per cycle, and
if it takes W cycles of the write path, the skid queue gains N (1 - P / W)
beats meanwhile. Once the hold is empty the TLPs arrive at the link rate and
the queue drains. The 140-byte write above (N = P = 10, B = 160, W = 15)
lowers the hold by 57.4 bytes, so a full hold lasts 6.7 such writes, and the
queue gains 3.3 beats with each, about 22 beats in all. No other split
stream at MPS 128 or 256 gives a larger count. At MPS 256 it stays below
15 beats, and for TLPs above 288 bytes below 18, because their header beats
are fewer per beat of payload. The count leaves out that the splitter takes
beats ahead of the pieces it sends within one TLP, which moves the peak by a
few beats. The skid queue holds 32 beats, ten more than the count.
The voq tests ``hold_dllp_split``, ``hold_short_split`` and
``hold_split_sweep`` send split streams behind such holds.

Packing
-------

A small TLP joins the tail cell of its sub-queue when all of the following
hold:

* The cell holds only whole small TLPs, has room from the next usable beat,
  and its unit is still the tail.
* For a non-posted or completion sub-queue, no posted TLP has entered the VOQ
  since the cell's first TLP (the cell's stamp equals the VOQ's posted count).
* The TLP has the same relaxation as the cell's first TLP (RO or relaxed
  completion, IDO, and with IDO the same ID hash), and the same credit class
  to return.
* The cell's summed header and data need stays within the partner's initial
  advertisement for that class, taken as the largest credit value the output
  has shown since its port last came up.
* When the cell is the head or the unit just behind the head, the decision
  falls in phase 0 or 1. In phase 0 the cell must also be out of reach of
  that cycle's grant, which can take the head of the VOQ's selected sub-queue
  while the VOQ shows a weight, and the second cell offered behind it.

A TLP whose relaxation differs from the cell's first TLP is never packed with
it, so every TLP of a cell qualifies for the relaxation the cell uses. The last
rule keeps the need that the scheduler sampled in phase 3 exact for the cell it
grants in phase 0, on either lane. A TLP that commits in phase 0 to a cell
within reach of the grant opens a new cell, whether or not the grant comes.
The cells within reach are registered in phase 3, so the packing decision
does not wait for the grant.

A TLP may start on an odd beat only when the even beat before it is still held
in the input's one merge register, which keeps the last half-filled bank word
written. Otherwise it starts on the next even beat and the skipped beat is
sent invalid.

Access schedule
---------------

The phase is the scheduler's timeslot phase. A grant arrives in phase 0, and
its cells leave on the crossbar in phases 0 to 3 of the next timeslot.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Memory
     - Phase 0
     - Phase 1
     - Phase 2
     - Phase 3
   * - Bank 0
     - write, flush read, scrub
     - crossbar read of a grant's first cell
     - crossbar read of its second cell
     - write, flush read, scrub
   * - Bank 1
     - crossbar read of the second cell of the last grant
     - write, flush read, scrub
     - write, flush read, scrub
     - crossbar read of a grant's first cell
   * - Links
     - next-cell read of a granted current cell, chain write, scrub
     - next-cell read after a flush take, chain write, scrub
     - next-cell read of a second cell, or after a flush take, chain write,
       scrub
     - next-cell read after a flush take, chain write, scrub
   * - Descriptors
     - descriptor write, head load, successor read, scrub
     - same
     - same
     - same
   * - Free list
     - spill or fill of four cells, scrub
     - same
     - same
     - same

Priorities within a slot run from left to right in each entry. A scrub uses
only a cycle with no functional access. The flush takes a cell only in phases
1 to 3 and not in a cycle in which a second cell's link read holds the link
memory, and it frees cells only in phases 0 and 2, because sent cells return
to the free list in phases 1 and 3. An input writes at most one cell per
timeslot, so over any run of timeslots it sends on average at most one cell
per timeslot as well, and each bank keeps on average two free cycles in four
for writes, the flush and scrubbing. The link memory takes at most two reads
per timeslot for a grant and one chain write.

Crossbar timing
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Action
   * - T (phase 0)
     - Grant for VOQ j. The head of the sub-queue shown in phase 3 gives its
       current cell, and a second cell if ``grant_two`` is set. Link read of
       the current cell. A head unit that ends is replaced at the end of the
       cycle
   * - T+1
     - Bank 0 read of the first cell
   * - T+2
     - Link read back, the address of the second cell, unless it starts the
       unit behind the head. Bank 0 read of the second cell. Link read of the
       second cell when the TLP goes on
   * - T+3
     - Bank 1 read of the first cell, which returns to the free list
   * - T+4
     - Bank 1 read of the second cell. Beat 0 of both cells on
       ``cell_out``. The head's new current cell is back and serves a grant
       in this cycle
   * - T+5
     - The second cell returns to the free list
   * - T+5 to T+7
     - Beats 1, 2 and 3

Each sub-queue decodes the grant on its own, from the grant register, the
class that the ordering engine registered in phase 2 and its own head
registers. Whether a grant ends the head unit, or the unit behind it, is then
known a few gates after the grant register, and the queue counts and the
head registers take that flag without a multiplexer by sub-queue index in
between. The credit return and the ID hash counters of the ordering engine
take a granted unit one cycle after the grant.

``cell_valid`` is high on all four beats of a lane that carries a cell,
``valid`` only on beats with data. The first cell of a long TLP has ``sop`` on
beat 0 and its last cell carries the end of the TLP. ``uerr`` is set on the
beats of a bank word read with a double-bit error, on every beat of a unit
whose descriptor or link read had one, and on every beat of a second cell
whose address came from a link read with one. ``split`` carries the MPS that
the ordering engine selected and has no user at the outputs.

At input 8, every first beat of a non-posted request without ``uerr`` is
checked against the completion tracker in the cycle it is on lane 0 of
``cell_out``. ``depart.check`` and ``depart.tag`` carry the header's tag, and
``kill`` is set on that beat when ``depart.live`` is 0. A request whose tag
ended while it was queued is therefore never carried out. The output drops it
and counts it in HOST_DISCARDS. The other inputs never raise ``check`` or
``kill``. Lane 1 never carries the start of a host request (see `Two-cell
grants`_), so its ``kill`` is always 0.

Credit return
-------------

A unit returns its credits when its last cell is granted. A packed unit returns
one header credit per TLP, and a piece of a split TLP returns what its record
carries (see `Splitting on entry`_). A discarded TLP returns its credits when
it is discarded, and a converted request returns non-posted credits when its
completion leaves. At inputs 0 to 7 a completion toward the input's own port
is the UR completion of a request that the ingress rejected. It returns one
non-posted header credit when it leaves or is discarded, because the ingress
holds the request's header for it. Returns collect per class and leave one
class per cycle, in turn, with the header and data totals of that class. Only
committed TLPs (``good`` = 1) are returned. At a reinitialization nothing is
returned, because the ingress resets its own ledger.

Flush and reinitialization
--------------------------

A flush of port p at input i (i not p) walks VOQ (i, p), one unit at a time in
cycles other than phase 0, while weights toward p stay zero and grants to VOQ
(i, p) are ignored.

* Posted TLPs and completions are discarded. Their cells are freed one at a
  time along their links, their credits are returned and each TLP is counted.
  A TLP whose first cell has already crossed is not counted here, because
  output p drops and counts its partial copy.
* At inputs 0 to 7 each non-posted unit is rewritten in place. Both bank
  words of its cell are read and every request header in it is replaced by a
  UR completion (completer ID bus 0, device p + 1, requester ID, tag, traffic
  class, RO and No Snoop of the request, IDO when the request had it and IDO
  Completion Enable of port i is set, byte count and lower address of the
  Base Specification's completion rules for a memory read, byte count 4 for
  other requests). A request turned into a UR completion at its verdict gets
  the same fields. The unit then joins the completion sub-queue of VOQ
  (i, i) with the posted count of that VOQ as its stamp, and returns
  non-posted credits when it leaves. Each converted request counts as a
  non-posted discard.
* At input 8 non-posted requests are discarded like the rest.

The ordering counters of VOQ (i, p) are then cleared. A TLP that reaches
input i for a blocked port meets the same fate at its verdict.

When p is input i itself, the input reinitializes. Every sub-queue, the free
list (a stack pointer and a counter of never-used cells) and the ordering
state are reset in one cycle, and no link is walked. The reinitialization
waits until the cells of every grant taken up to the cycle in which
``flush_valid`` is first seen have crossed and returned to the free list, so
a cell on the crossbar always keeps its four beats. From the next cycle until
the reinitialization has ended every grant is ignored. The wait adds at most
nine cycles. The TLPs held, including one committed in the reinitialization
cycle, are counted as discards of port p by class. A TLP whose first cell has
crossed is left to the output that drops its partial copy, which counts it. A
TLP arriving at that moment is dropped up to its last beat.

``flush_done[INPUT]`` rises when the walk or the reinitialization has ended and
every discard has been reported, and stays high while ``flush_valid`` is held
for the same port. Discards are reported one per cycle on ``discard`` (port
and class) and mirrored on ``discard_pulse[INPUT]``.

Errors
------

A double-bit error in a bank word flags the beats read from it. A double-bit
error in a link or descriptor read flags the rest of the unit, whose cells are
then not returned to the free list. A double-bit error in a free-list word
drops its four cells. Each raises ERR_UNCORR_INTERNAL. A root port's input is
then normally reinitialized by containment, which recovers the lost cells.

Input 8 has no containment and reinitializes itself after a double-bit error
in its free list, link or descriptor memory, whether a functional read or the
scrubber finds it. A double-bit error in a bank word does not reinitialize
it. The sequence is as follows.

#. From the cycle after the error, the ordering engine is shown only head
   units whose first cell has crossed, and no unit behind a head is offered as
   a second cell. The selection of the next phase 2 therefore starts no new
   TLP, and no grant after it does either. The input admits no new TLP, and
   a TLP in progress is taken to its end.
#. Units whose first cell has crossed are sent to their last cell, so no
   output is left with part of a TLP. Cells whose address came from a
   corrupted word are sent with ``uerr``.
#. When no started head is left, the send pipeline is empty, the write path
   has committed its last TLP and no flush is in progress, the input
   reinitializes as a contained root-port input does, and ``depart.purge`` is
   raised for that cycle.
#. The completion tracker ends every request that was queued in input 8 with
   an error. Every posted write and completion still held (each piece of a
   split TLP counts as one) is reported on ``discard`` with port 8 and kind
   DISCARD_UNCORR. The credits of everything held return to the host bridge,
   which keeps its own ledger.

A flush that arrives meanwhile is carried out first. The error itself raises
ERR_UNCORR_INTERNAL, from the store for a functional read and from the
scrubber for its own find, and sets HOST_ERROR.

Input 8 also counts the host requests it holds, from the first beat of each to
its start beat on lane 0 of ``cell_out`` or its discard, and raises
``depart.empty`` while the count is zero. A request whose header beat carries
``uerr`` leaves without a departure check, because its tag cannot be read.
The tracker frees the index of such a request when ``empty`` is next raised.

Ordering engine
---------------

Every sub-queue is a FIFO, so TLPs of one class never pass each other. Each
unit records at enqueue the VOQ's posted count (``posted_in``), and each VOQ
counts the posted TLPs that have left (``posted_out``, updated when a posted
unit's last cell is granted). A non-posted or completion head is eligible when
one of the following holds:

* ``posted_out`` has reached its stamp, so every earlier posted TLP has left.
* It is a completion with RO set, or an I/O or configuration write
  completion.
* IDO is set and the VOQ's counter of queued posted TLPs for its ID hash is
  zero.

Posted heads are always eligible. The ID hash is the XOR of the five 3-bit
fields and bit 15 of the 16-bit ID, and each VOQ keeps eight counters of
queued posted TLPs, one per hash value. A posted TLP leaves its counter one
cycle after its grant, which can hold an IDO head back by one timeslot but
never lets it pass. Posted TLPs with the same ID always
share a counter, so IDO never lets a TLP pass a posted TLP with its own ID.

Head selection
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Cycle
     - Logic
     - Registered
   * - every cycle
     - Eligibility of each head (12-bit stamp subtraction, hash counter
       test), age order of the three heads of each VOQ (three 12-bit
       subtractions of arrival numbers)
     - ``order_ok``, age flags
   * - phase 2
     - Need at the output's current MPS and RCB, credit test against
       ``avail`` (8- and 12-bit compares), claim test, oldest eligible head
       with credits
     - selected class, need, split size, weight enable
   * - phases 3 and 0
     - Selection held for the scheduler's sample and the grant
     -

A VOQ whose first cell of a TLP has crossed stays on that TLP until its last
cell. Such a head shows ``need.cont`` = 1 and skips the ordering and credit
tests. The weight of VOQ j is its count of cells not yet granted, gated by the
registered selection and at once by ``pool_ok``, ``blocked`` of output j and
``blocked`` of this input.

Two-cell grants
~~~~~~~~~~~~~~~

The selection also offers a second cell of the selected sub-queue on
``need_second``:

* When the head unit has two cells or more left, the second cell is its next
  cell. It continues the same TLP, so ``valid`` and ``cont`` are set and no
  credits are asked, because they were reserved with the TLP's first cell.
* When the head unit has one cell left, the second cell is the first cell of
  the unit behind it, with ``cont`` clear and the header and data need of that
  unit. It is offered only when the class was also selected in the previous
  timeslot, that unit is eligible under the ordering rules above, no other
  input holds the claim of the class at the output, and, for a unit of one
  cell, at most one more unit follows it. At input 8 a non-posted
  unit is never offered this way, because the departure check looks at lane 0
  only.

The unit behind the head is the tail while the sub-queue holds two units, and
otherwise the VOQ's successor register. When a unit of the selected class is
appended behind the head and one other unit, that other unit is copied from
the tail registers into the successor register, and a successor read ahead
never replaces one of the selected class. Because the selected class is
registered at the end of the selection cycle, these rules cover the offered
unit from that cycle on only when the class does not change, which is why a
changed class offers no unit behind. The offered unit is therefore still in
registers when the grant arrives.

A grant with ``grant_two`` takes both cells, the VOQ's cell count drops by
two, and the second cell leaves on lane 1 in the same beats as the first. When
the second cell starts the unit behind, its address comes from that unit's
first cell at the grant instead of a link read, the head unit ends, and the
unit behind becomes the head with its first cell gone, or ends as well when it
has one cell. Both units return their credits and update the posted counts in
the grant cycle. When both end, the new head is the tail, the unit appended in
that cycle, or, only when appends deepened the queue after the offer, a
descriptor loaded from the last cell of the unit behind.

The scheduler may grant one cell when two are offered, and a ``grant_two``
for a head that cannot give the offered second cell raises
ERR_UNCORR_INTERNAL.

Credit need
~~~~~~~~~~~

Every TLP in the store, whole or a piece, needs one header credit and its
payload rounded up to 16-byte data credits, and a packed cell needs the sum of
its TLPs. The need does not depend on the egress's current MPS or RCB, because
the pieces were cut when the TLP was written.

Claims and credit stalls
~~~~~~~~~~~~~~~~~~~~~~~~

Each head counts the timeslots in which it was eligible but failed the credit
or claim test. The count restarts when the head changes or its first cell
crosses. From CLAIM_WAIT timeslots on (and at least one) the input raises
``claim_req`` of the class at that output. The request stays raised while the
head is eligible under the ordering rules, also after its credits return, and
drops when the head changes or its first cell crosses. The scheduler grants a
selection two timeslots after it is made at the earliest. A request dropped as
soon as the head fits would hand the claim to another waiting input, whose
claim would then close this head's weight before the grant. While
``claim_valid`` of a class names another input, no head of that class toward
that output is selected. When the count reaches STALL_LIMIT (0 disables it),
``stall_event`` pulses once for the output.

Interface between store and ordering engine
-------------------------------------------

``wk_order_if`` carries the head summary of all 27 sub-queues and the cell
count of each VOQ from the store, and single events for a posted TLP entering a
VOQ, a new unit, a posted unit leaving (with its TLP count and ID hashes), a
VOQ cleared by a flush, and the reinitialization. The engine returns each VOQ's
posted and arrival counts, its selected class and split size, and the partner
advertisement seen at each output.

Verification
------------

The unit testbench is ``dv/voq`` (``make test-voq``). It drives one input 3 and
one input 8 with a stream driver, a scheduler model that grants one VOQ per
timeslot from the phase-3 weights, adds the offered second cell with a set
probability when the credits of both fit, and reserves the sampled needs, credit
ledgers and port state under test control, and a receiver that reassembles
each output's TLPs, taking the second cell of a grant after the first. The
driver sends a beat in every cycle in which ``ready`` is high. Tests that send
long or split TLPs back to back pace input 3 at the Gen3 x4 rate instead,
counting the sequence number, LCRC and framing of each TLP. The pace carries
over one beat and its framing besides the current cycle's share of the link,
as the physical layer model does, so one-beat TLPs also arrive at the link
rate. A test that sends its TLPs one at a time leaves an idle cycle or two
between them. A test that queues a whole stream has each TLP start in the
cycle after the one before whenever the pace allows it. The tests of the
split path ignore ``ready``, as a root port's ingress does, at that rate or at
one beat per cycle, and fail on any beat not taken. The scoreboard is written from the rules of this chapter
and the interface specification. It checks contents, loss and duplication,
ordering against every earlier TLP still queued toward the output, packing,
that each grant reserves exactly the need of the TLPs that start in each of its
cells, that a second cell is offered only from a VOQ of two or more cells and
with the class of the first,
the weight zeroing rules, discards by port and class, and the credits returned
when idle. The expected pieces of a split TLP come from the testbench's own
model of the splitting rules of the interface specification (``split_tlp``),
which rewrites Length, address, byte enables, Byte Count and Lower Address
from the Base Specification's definitions. ``wk_voq_chk`` is bound to every
``wk_voq`` and checks that no cell is handed out or returned twice, queue
counts, the write queues, link write order, TLP spacing, the host admission
rate and cell alignment. ``wk_voq_split_chk`` is bound to every
``wk_voq_write`` and checks that the pieces of each TLP that ends good return
one header credit and exactly the data credits given by the TLP's own Length,
that no TLP becomes more than five pieces, and that the skid queue of a
root-port input takes every beat offered once the store is initialized and
while the port is not blocked.

The ``hold_`` tests pace input 3 as the physical layer of the interface
specification (Receive and transmit streams) at Gen3 x4. The link partner
sends every queued packet back to back at 10.26 bytes per cycle, each with its
sequence number, LCRC and 2 bytes of framing. A packet beat is presented, one
per cycle at most, as soon as the link has carried it, and what the link has
carried and the stream has not yet presented is the hold. A packet that
reaches an idle link starts at the phase that leaves the most link data held,
just too late for its first beat to be presented a cycle earlier. Behind the
physical layer, TLP beat k is sent in the cycle after packet beat k + 1 and
the last beat two cycles after the last packet beat, as the data link layer
realigns the stream (Data link layer microarchitecture, Receive path). A DLLP
takes a stream cycle and never reaches the store. A hold above 384 bytes
fails the test, because the stimulus would then exceed the specification. The
pass criterion is ``a_skid_takes_every_beat``, the check on every beat
offered and the scoreboard. The skid queue occupancy that the tests print is
read from the RTL and only reported.

Memory errors are injected through ``wk_ram_1rw_upset``, which is bound to
every RAM of the testbench and flips stored bits of a logical word wherever
the tiling placed it. The tracker stand-in of input 8 sees ``depart.purge``,
and the scoreboard then takes every TLP still held as gone: a request is left
to the tracker, and any other TLP is expected on ``discard`` with port 8.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks
     - Result (seed 1)
   * - ``basic``
     - Mixed TLPs to all outputs
     - Passes
   * - ``pack_rules``
     - Packing, and a partner with PH 2 limiting cells to two TLPs
     - Passes
   * - ``pack_relaxation``
     - A relaxed and a strict completion, an IDO and a plain read, behind a
       stuck posted write
     - Passes
   * - ``posted_pass_np``
     - Posted writes pass a read without credits
     - Passes
   * - ``ido_ro_pass``
     - RO, relaxed completion and IDO pass, same-ID IDO does not
     - Passes
   * - ``continuation_credits``
     - A 512-byte write completes on the credits of its first cell
     - Passes
   * - ``claim``
     - Claim after CLAIM_WAIT, held off by another input's claim
     - Passes
   * - ``credit_stall``
     - One stall report against the right port after STALL_LIMIT
     - Passes
   * - ``head_split``
     - A 512-byte write toward a partner at MPS 128 with PH 1 and PD 8 arrives
       as four pieces
     - Passes
   * - ``split_write``
     - 512-byte writes 4 bytes past a 128-byte boundary, three- and four-DW
       headers, at MPS 128: five pieces each, PH 1 and PD 32 returned
     - Passes
   * - ``split_completion``
     - The worked example of the interface specification, then completions
       at MPS 128 and 256 with RCB 64 and 128, Byte Count and Lower Address
       of every piece
     - Passes
   * - ``split_digest``
     - A 512-byte write with a digest toward MPS 128 stays whole
     - Passes
   * - ``split_credit_burst``
     - 40 split writes, then 64 one-cell writes held in the store, with the
       credits returned equal to those consumed when idle
     - Passes
   * - ``split_align_link``
     - Writes with three- and four-DW headers and completions at every DW
       offset from a piece boundary, at MPS 128 with RCB 64 and MPS 256 with
       RCB 128, back to back at the Gen3 x4 rate, with no beat lost
     - Passes
   * - ``split_align_beat``
     - The same TLPs at one beat per cycle, each followed by the idle time
       the link needs for it
     - Passes
   * - ``split_follow_link``
     - Split writes of 196 and 184 bytes and a split completion, each
       followed at once or a few cycles later by an unsplit TLP of 64 to 164
       bytes, at the Gen3 x4 rate, every TLP delivered whole
     - Passes
   * - ``split_follow_beat``
     - The same pairs at one beat per cycle, each pair followed by the idle
       time the link needs for it
     - Passes
   * - ``split_cut_replay``
     - Writes of 132 to 140 bytes at a 128-byte boundary toward MPS 128, cut
       short by a new start and then replayed. The cut copy returns nothing,
       and the replay returns PH 1 and its own data credits
     - Passes
   * - ``split_stream_link``
     - Streams of 30 back-to-back TLPs at the Gen3 x4 rate toward MPS 128:
       writes at 7Ch of 136 bytes with a four-DW header and of 136, 140 and
       160 bytes with a three-DW header, four-DW writes of 140 bytes at 78h
       and 144 bytes at 74h, completions at Lower Address 7Ch of 136, 140 and
       160 bytes at RCB 128 and of 136, 160, 200 and 204 bytes at RCB 64.
       Then the 140-byte three-DW write alternating with a one-beat read
       toward the same output, with a two-beat write toward another output,
       or with both, and the 136-byte four-DW write and the 140-byte
       completion at RCB 128 with both. Every TLP arrives in the pieces
       expected (two or three), no beat is lost, and the credits return
     - Passes (largest skid queue occupancy 3 beats, in the streams with
       reads). Before the splitter planned the first piece from the
       header beat, ``a_skid_takes_every_beat`` fired at the eighth write of
       the first stream
   * - ``split_stream_sweep``
     - Streams of six identical back-to-back TLPs at the Gen3 x4 rate, each
       started while the store holds 24 pieces or fewer, of writes with
       three- and four-DW headers and of completions at RCB 64 and 128. At
       MPS 128 they take every length from 33 to 72 DW at every DW offset
       within the MPS (every Lower Address for completions). At MPS 256 they
       take every length from 65 to 128 DW at a quarter of the offsets, those
       equal modulo 4 to the length in DW divided by 4, so every offset and
       every pairing of offset and length modulo 4 occurs. Then come 200
       streams at MPS 128 of random kind, offset and length from 73 to 128
       DW. MPS 512 is left out, because the ingress accepts no payload above
       512 bytes. The pieces delivered equal the count from the splitting
       rules, no beat is lost, and the credits return. The largest skid queue
       occupancy is printed
     - Passes (8,392 streams, 127,368 pieces, largest skid queue occupancy
       2 beats). Before the splitter planned the first piece from the
       header beat, ``a_skid_takes_every_beat`` fired at the fifth copy of a
       144-byte three-DW write at 7Ch
   * - ``hold_dllp_split``
     - 64 DLLPs, then at once 30 writes of 140 bytes at 7Ch with a three-DW
       header toward MPS 128, each in pieces of 4, 128 and 8 bytes, paced by
       the physical layer's hold. Then the same with a four-DW header, and
       with completions of 140 bytes at Lower Address 7Ch and RCB 128. Every
       TLP arrives in its three pieces, no beat is lost, and the credits
       return
     - Passes (hold 152 bytes, largest skid queue occupancy 8, 7 and 8
       beats). Fails on ``a_skid_takes_every_beat`` with a skid queue of 8
       beats
   * - ``hold_short_split``
     - The same with 300 TLPs of 12 bytes (three-DW reads and completions
       without data toward five outputs) ahead of each stream instead of the
       DLLPs. Every TLP leaves
     - Passes (hold 171 bytes, largest skid queue occupancy 9, 7 and 9
       beats). Fails on ``a_skid_takes_every_beat`` with a skid queue of 8
       beats
   * - ``hold_split_sweep``
     - The MPS 128 part of ``split_stream_sweep`` (writes with three- and
       four-DW headers and completions at RCB 64 and 128, every length from
       33 to 72 DW at every offset), ten copies of each TLP behind 166 DLLPs
       that fill the hold to 382.5 bytes. The pieces delivered equal the
       count from the splitting rules, no beat is lost, and the credits
       return. MPS 256 and longer TLPs are left out, because by the count of
       `Splitting on entry`_ they fill the queue less
     - Passes (5,120 streams, 130,760 pieces, hold 382 bytes, largest skid
       queue occupancy 21 beats for three-DW writes and completions at RCB
       128, both of 140 bytes at 7Ch, 19 for four-DW writes, 13 for
       completions at RCB 64). Fails on ``a_skid_takes_every_beat`` with a
       skid queue of 8 beats
   * - ``flush_ur``
     - Flush with each class queued, UR completion contents, arrivals for
       the blocked port
     - Passes
   * - ``ur_ido``
     - Reads with and without IDO turned into UR completions by a flush and
       at the verdict, first with IDO Completion Enable of the input's port
       clear, then set. IDO is set only on the completions of reads with IDO
       while the enable is set
     - Passes
   * - ``cpl_report``
     - Completions toward an open port reported once each on ``cpl_keep``,
       completions toward a blocked port once each on ``cpl_drop``, with their
       headers, and one ``flushed_valid`` for the flush toward the blocked
       port
     - Passes
   * - ``reinit``
     - Reinitialization in mid-traffic, then 495 cells of new TLPs
     - Passes
   * - ``reinit_grant``
     - ``reinit`` with a grant that lands in the first cycle of the flush
     - Passes
   * - ``reject_release``
     - Bad TLPs of up to nine cells, then 495 cells still fit
     - Passes
   * - ``dbe_uerr``
     - Double-bit errors in bank 0 flag the beats and raise the error
     - Passes
   * - ``host_admit_rate``
     - Host input at full rate and a flush of input 8's requests
     - Passes
   * - ``credit_return_idle``
     - Credits of committed, diverted and flushed TLPs all return
     - Passes
   * - ``mps_change``
     - MPS raised with pieces queued, which keep the size they were cut to
     - Passes
   * - ``throughput``
     - 64 one-cell units leave in 258 cycles, one per timeslot
     - Passes
   * - ``scrub``
     - Every memory of both inputs gets scrub slots under full traffic
     - Passes
   * - ``reset_mid``
     - Reset in mid-traffic and a TLP in the first cycle after it
     - Passes
   * - ``random``
     - 1500 random TLPs with bad ones, MPS changes and credit starvation
     - Passes
   * - ``two_cell_throughput``
     - 32 two-cell writes leave in 130 cycles, one TLP per grant
     - Passes
   * - ``two_cell_continuation``
     - ``continuation_credits`` with every offered second cell granted
     - Passes
   * - ``two_cell_flush``
     - ``flush_ur`` with every offered second cell granted
     - Passes
   * - ``two_cell_random``
     - ``random`` with 60% of the offered second cells granted
     - Passes
   * - ``two_cell_dbe``
     - ``dbe_uerr`` with every offered second cell granted, so flagged second
       cells are checked as well
     - Passes
   * - ``two_cell_next_throughput``
     - 64 alternating 20-byte and 36-byte writes, one cell each, streamed at
       the input's full rate. The last cell must leave within 24 cycles of the
       last TLP with two-cell grants and sooner than with one cell per grant,
       and 4 grants or more take the unit behind the head
     - Passes (10 cycles, against 232 with one cell per grant)
   * - ``two_cell_next_credits``
     - A unit behind whose credits fit only without the head's waits for its
       own grant, and goes with the head when both fit
     - Passes
   * - ``two_cell_next_order``
     - A strict completion behind a relaxed one is not offered while a posted
       write that arrived before both is stuck
     - Passes
   * - ``two_cell_next_posted``
     - A read behind a read is not offered while a posted write that entered
       between them is stuck, and goes in the same grant without it
     - Passes
   * - ``two_cell_pack_random``
     - 3000 TLPs of one to four beats toward three outputs, every offered
       second cell granted, with the bank write queue assertion armed. 50
       grants or more take the unit behind the head
     - Passes
   * - ``host_reinit_link``
     - Every link word of input 8 corrupted under 80 queued TLPs and half
       the grants taken. Input 8 reinitializes once, with no grant
       outstanding and no TLP half across, every request then queued is left
       to the tracker, every other TLP (or piece) is counted with port 8 and
       DISCARD_UNCORR, ``empty`` is back, 512 cells are free, 495 cells of
       new writes fit, and all credits return
     - Passes (27 requests, 58 TLPs)
   * - ``host_reinit_desc``
     - ``host_reinit_link`` with the descriptor memory corrupted
     - Passes (29 requests, 59 TLPs)
   * - ``host_reinit_free``
     - ``host_reinit_link`` with the free-list memory corrupted after 150
       TLPs have spilled free cells into it
     - Passes (2 requests, 1 TLP)
   * - ``two_cell_host_reinit``
     - ``host_reinit_link`` with 60% of the offered second cells granted
     - Passes
   * - ``host_scrub_link``
     - A double-bit error in a link word of a cell never used since reset,
       under 80 queued TLPs with a tenth of the grants taken. The scrubber
       finds it and input 8 reinitializes once, with the outcome and checks
       of ``host_reinit_link``
     - Passes
   * - ``host_scrub_desc``
     - ``host_scrub_link`` with the descriptor memory
     - Passes
   * - ``host_scrub_free``
     - ``host_scrub_link`` with the last free-list word, which no spill
       reaches
     - Passes
   * - ``flush_stress``
     - Sixteen rounds of 60 small, split and packed TLPs with 60% of the
       offered second cells granted, each ended by a flush of a random port or
       a reinitialization of this input, half of them with a grant in the
       first cycle of the flush. Contents, order, cells handed out and
       returned, and the discards by port and class, where a TLP half across
       is counted by the output and not by the input
     - Passes
   * - ``flush_mid_cell``
     - Sixteen rounds of ``flush_stress`` traffic with half of the offered
       second cells granted. Every other round reinitializes this input with
       ``flush_valid`` raised in the second beat of a cell on the crossbar, or
       in phase 2 after a two-cell grant whose banks are still being read.
       Every cell keeps its four beats, no cell granted before the
       reinitialization returns to the free list after it, and the discards
       match by port and class
     - Passes
   * - ``ur_return``
     - A UR completion of the ingress for each kind of rejected non-posted
       request (I/O read and write, configuration read and write, locked read,
       the three AtomicOps, memory read), with and without IDO, alone and
       36 held in the store together. Each returns exactly one non-posted
       header credit and nothing to any other class
     - Passes
   * - ``ur_return_discard``
     - Each kind reaching the store while its own port is blocked after a
       reinitialization returns exactly one non-posted header credit, and
       those queued when the input reinitializes return nothing
     - Passes
   * - ``ur_return_many``
     - 192 UR completions, each sent only with one of the 64 advertised
       non-posted headers free, the first 64 held in the store at once. No
       completion credit comes back, and 64 memory reads still pass after
       them
     - Passes
   * - ``dbe_bank0_beats``
     - Two check bits flipped in every bank 0 word of both inputs under
       mixed traffic with 60% of the offered second cells granted. Each beat
       on either lane carries ``uerr`` exactly when it came from bank 0, every
       read reports ERR_UNCORR_INTERNAL, and host requests with a flagged
       header leave ``empty`` raised once the store drains
     - Passes
   * - ``dbe_bank1_beats``
     - ``dbe_bank0_beats`` with bank 1
     - Passes
   * - ``link_rate_16_byte``
     - 1,200 one-beat TLPs of 16 bytes (one-DW writes and four-DW reads)
       toward seven outputs, queued at once and paced at the Gen3 x4 rate of
       one every 2.34 cycles, ignoring ``ready``. No beat is lost and every
       TLP leaves
     - Passes (2,805 cycles against 2,808 of link time)
   * - ``link_rate_12_byte``
     - The same with 2,400 TLPs of 12 bytes (three-DW reads and completions
       without data), one every 1.95 cycles
     - Fails. The write path takes a one-beat TLP every two cycles, so the
       skid queue gains a beat about every 40 TLPs, and the first beat of TLP
       1,236 is lost
   * - ``one_beat_fresh_cells``
     - 1,200 completions without data toward one output, one every two
       cycles, with IDO alternating so that each takes a new cell and writes
       bank 0, while two-cell grants read bank 0 in phases 1 and 2. No beat is
       lost and no bank write queue is pushed while full
     - Passes (599 two-cell grants)
   * - ``one_beat_then_two``
     - 1,200 TLPs alternating 12-byte reads and 20-byte writes in the
       cadence of the receive stream at its full rate (the read, both beats
       of the write, one idle cycle), ignoring ``ready``. No beat is lost and
       every TLP leaves
     - Passes

Synthesis
---------

Each input kind was mapped alone with the stock flow by
``make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 0"`` and
``make synth SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 8"`` and timed at the ASAP7
slow corner before placement, on data pins, at 384 MHz (2604 ps).

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 16 30

   * - Input
     - Cells
     - Area (um2)
     - Worst setup slack
     - Worst path
   * - 0 (root port)
     - 249,012
     - 49,344
     - +235.5 ps
     - Grant through the posted departure count of the ordering engine (41
       levels)
   * - 8 (host)
     - 214,946
     - 44,566
     - +289.1 ps
     - Grant through the posted departure count of the ordering engine (39
       levels)

Hold before placement is +61.7 ps at worst in both, on flops driving output
ports. Input 0 was mapped with the 32-beat skid queue, whose worst path has
+1116.0 ps of slack. Input 8, which has no skid queue, was not mapped again.

Limits
------

* A one-cell unit behind the head is not offered while two units or more
  follow it, because a grant ending both would have to load the new head from
  the descriptor memory and would lose the next timeslot. A deep queue of
  one-cell units therefore moves one cell per grant until three units are
  left.
* The skid queue of a root-port input holds 32 beats. It relies on the
  physical layer presenting beats faster than the link only while it empties
  a hold of at most 384 bytes (interface specification, Receive and transmit
  streams), because the ingress cannot be held back. The margin over the
  largest count of `Splitting on entry`_ is shown by simulation, not proved.
  Split TLPs presented at one beat per cycle for longer can overflow the
  queue, which by the same count fills within about ten of the 140-byte
  writes.
* The index of a host request whose header beat had a double-bit error at
  input 8 stays out of allocation until input 8 next holds no host request.
  The request itself ends at its timeout.
* The reinitialization of input 8 waits for every TLP that has started to
  cross, and input 8 takes no new TLP meanwhile. An output that stops taking
  cells without being flushed (a full pool behind a partner that returns no
  credits, with ERR_CREDIT_STALL containment disabled) therefore holds the
  host input until it moves again.
* A host request that times out while still queued at input 8 is not removed
  by the store.
* The registers per sub-queue make the store about 14,600 flip-flops per
  input before synthesis.
