Crossbar and reassembly
=======================

Granted cells cross ``wk_xbar``, a 9 x 9 switch with two 128-bit lanes per
port, and are rebuilt into whole TLPs by one ``wk_reasm`` per output. Each reassembly unit
holds a pool of 128 cells, keeps one reassembly context per input, releases a
TLP to its egress only when all of its cells have arrived, and hands released
TLPs on in release order. Outputs 0 to 7 feed the egress transaction layer of
their root port. Output 8 feeds the host bridge and keeps one release queue per
class, with ``wk_reasm_quota`` acting as its credit ledger.

Crossbar
--------

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous active-low reset
   * - ``cfg``
     - ``wk_xbar_cfg_if.xbar``
     - ``sel_valid`` and ``sel_src`` per output, in phase 0
   * - ``in[9]``
     - ``wk_cell_if.dst``
     - Cell beats from the nine inputs, two lanes each
   * - ``out[9]``
     - ``wk_cell_if.src``
     - Registered cell beats toward the nine reassembly units, two lanes each

A ``wk_cell_if`` carries ``XBAR_LANES`` (2) lanes. Lane 0 carries the first cell
of a grant and lane 1 the second, beat for beat in the same cycles, and both
come from one input, so ``src_port`` is shared. Each lane has its own
``cell_valid``, ``valid``, ``data``, ``sop``, ``eop``, ``nbytes``, ``split``,
``uerr`` and ``kill``. A grant of one cell leaves lane 1 idle.

The selection of an output is delayed by ``XBAR_SEL_DELAY`` (4) cycles and then
held for the four beats of the cell. Both lanes and every sideband field of a
beat cross with it. The output is registered, so an output with nothing
selected shows all valid flags low one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event, for a grant in cycle T (phase 0)
   * - T
     - ``sel_valid[j]`` and ``sel_src[j]``, ``rsv_valid`` of output j
   * - T+4 to T+7
     - Beats 0 to 3 of both cells on ``in[i]``, switched to output j
   * - T+5 to T+8
     - Beats 0 to 3 on ``out[j]``, phases 0 to 3 of the reassembly unit

Reassembly ports
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous active-low reset
   * - ``cell_in``
     - ``wk_cell_if.dst``
     - Cells from the crossbar output
   * - ``xcfg``
     - ``wk_xbar_cfg_if.pool``
     - Grants toward this output, which align the timeslot phase and track
       cells still on their way
   * - ``credit``
     - ``wk_credit_if.pool``
     - ``rsv_valid`` and ``rsv_need_second`` in, ``pool_ok`` and ``pool_two``
       out
   * - ``tlp_out``
     - ``wk_tlp_if.src``
     - Whole TLPs toward the egress or the host bridge, with the input that
       sent each one in ``meta.src``
   * - ``host_ready[3]``
     - in
     - Per class, the host bridge can take a TLP of that class. Used at
       output 8 only, tied high elsewhere
   * - ``ledger``
     - ``wk_reasm_ledger_if.reasm``
     - Unit completions, purges and departures toward the credit ledger
   * - ``contain``
     - ``wk_contain_if.unit``
     - Step 3 of a flush, ``reasm_done[OUTPUT]`` and
       ``discard_pulse[OUTPUT]`` out
   * - ``discard``
     - ``wk_discard_if.src``
     - One event per dropped TLP, with the port and counter it belongs to
   * - ``scrub[2]``
     - ``wk_scrub_if.ram``
     - Scrub ports of pool bank 0 and bank 1
   * - ``err``
     - ``wk_err_if.src``
     - ERR_UNCORR_INTERNAL with the header of the TLP where it is known

The parameter ``OUTPUT`` (0 to 8) selects the port.

Pool
----

The pool has 128 cells in two one-port SECDED banks (``wk_ecc_ram``, 128 words
of 256 data bits each). Bank 0 holds beats 0 and 1 of a cell and bank 1 beats 2
and 3, at the word whose address is the cell number. The rest of a cell's state
is kept in flip-flops: its next-cell link, the valid, sop, eop and byte count
of each beat, the split size of its first TLP and the class of its unit.

Cells are linked into lists. The free list holds unused cells. A reassembly
context holds the chain of a TLP still arriving. Each release queue is one list
of the released units, in release order. Output 8 has three release queues,
one per class, and the other outputs one.

Access schedule
~~~~~~~~~~~~~~~

The phase counter runs one cycle behind the scheduler's. It is 3 in the first
cycle after reset, and the cycle after a grant toward this output is phase 0,
so an upset in the counter lasts only until the next grant. Beat b of both cells of
a grant is on ``cell_in`` in phase b and is registered for one cycle before
use. Every bank and list access has a fixed phase, so no two requests meet.
The first cell of a grant is settled in phase 0 and the second, which always
belongs to the same input, in phase 1, after the first has updated the
context.

.. list-table::
   :header-rows: 1
   :widths: 10 20 20 50

   * - Phase
     - Bank 0
     - Bank 1
     - Lists
   * - 0
     - Read (reader)
     - Write beats 2 and 3 of the first cell
     - The cells of a grant arrive and take the free-list head and the cell
       after it. The previous first cell joins its context's chain, and its
       unit is settled
   * - 1
     - Scrub, or read of a second short cell (reader)
     - Write beats 2 and 3 of the previous second cell
     - The previous second cell joins its chain and its unit is settled. A
       unit completed by the first cell is appended to its release queue, or
       its chain is returned to the free list
   * - 2
     - Write beats 0 and 1 of the first cell
     - Read (reader)
     - The reader takes the head cell of its queue, or the head cell and the
       cell behind it, and frees them. A unit completed by the second cell is
       released or returned in the same cycle
   * - 3
     - Write beats 0 and 1 of the second cell
     - Scrub
     - A dropped chain returns to the free list. The reader picks the queue
       it serves next

The links are flip-flops with two write ports, so a chain and a release, a
chain and a return, or a taken cell and a returned unit can meet in one cycle.
Bank 1 keeps phase 3 for scrubbing while two cells arrive in every timeslot.
Phase 1 is the scrub cycle of bank 0, which a root-port output lends to the
reader for a second short cell (see Release and output). Output 8 never uses
it.

Reassembly contexts
-------------------

A unit is what one reservation pays for. It is either one TLP of more than
four beats, whose cells arrive in order from one input, or one cell that holds
whole TLPs of four beats or fewer. A cell whose beat 0 carries sop starts a
unit, and a cell that holds an eop ends it. Each input has one context, which
holds the first cell, the last cell, the cell count and an error flag of the
unit still arriving from that input.

When a unit is complete it is released, unless a beat of it arrived with
``uerr``. Then the whole unit is discarded, which for a packed cell means every
TLP in it. The unit's cells return to the free list in one step, because the
chain is spliced onto the free list's tail.

Cells that break these rules are dropped and reported as ERR_UNCORR_INTERNAL.
They are a continuation cell with no unit in progress, a cell with no valid
beat, a new unit while one is in progress from the same input (the old unit is
dropped) and a unit of more than ``MAX_TLP_CELLS`` (9) cells.

Pool space
~~~~~~~~~~

A counter of available cells starts at 128. Every ``rsv_valid`` takes one cell,
continuation cells included, a valid ``rsv_need_second`` takes a second, and
every cell returned to the free list gives one back. ``pool_ok`` is high while
the counter is not zero and ``pool_two`` while it is at least 2, from the cycle
after a grant. Partial units hold at most 9 x 8 = 72 cells, so a partial TLP can always
complete once released TLPs have left. At a root port output released TLPs
always leave, because their credits are already reserved.

Release and output
------------------

The reader reads one cell per timeslot, or two short cells at a root-port
output. It chooses a queue in phase 3, takes that queue's head cell and reads
bank 0 in phase 0, and reads bank 1 and frees the cell in phase 2. The choice
and the lookup of the cell sit in different cycles to keep each of them to one
128-way selection. The valid beats go into a 12-beat output FIFO, one beat per
cycle from phase 2 to phase 1. A queue is chosen only when the FIFO has room
for all the beats already on their way and four more, so a stream of full
cells leaves at one beat per cycle. Every TLP of a packed cell leaves from one
read.

Second short cell
~~~~~~~~~~~~~~~~~

A cell is short when its TLPs end within its first two beats, so its bank 1
word holds nothing. One pool cell per timeslot cannot keep a Gen3 x4 link busy
with one-beat TLPs granted one or two to a cell (a 12-byte read takes 1.95 link
cycles). So when the head cell of a root-port output's queue and the cell
behind it are both short, the reader also reads the second cell's bank 0 word
in phase 1.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Phase
     - Second read
   * - 3
     - The queue is chosen, and the cell behind its head and whether the
       queue holds one are registered
   * - 0
     - The head cell is read. The second read is decided from the sideband of
       both cells and the bank's scrub request
   * - 1
     - Bank 0 word of the second cell is read
   * - 2
     - Both cells are freed together, and the queue head moves past the second
   * - 3
     - The second cell's word arrives. Its beats enter the FIFO in phases 0
       and 1, which a short head cell leaves free

The two cells need not come from the same input or unit. The FIFO room rule is
unchanged, because two short cells hold at most four beats.

Phase 1 is also the scrub cycle of bank 0. The reader leaves it to the scrubber
in every timeslot in which the bank's scrub request is pending when the second
read is decided, so a scrub request of bank 0 is answered within three
timeslots (12 cycles), a write-back included. The scrubber therefore keeps the
cycle at least once in every 64 timeslots at any pace up to one word per 256
cycles, which visits the 128 words of a pool bank in 32,768 cycles. At the
scrubber's pace of one word per 1,024 cycles a stream of short cells loses one
second read in 256 timeslots, or two when the word needs a write-back.

With the second read, ``make link-util`` measures a stream of 16-byte TLPs at
100% on every link (worst link), where one cell per timeslot had given 91.5%.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Run of ``make link-util``
     - Worst link busy
   * - 16, 32, 64 and 128-byte TLPs
     - 100%
   * - 76, 140 and 268-byte TLPs
     - 99.9%
   * - 524-byte TLPs
     - 99.8%
   * - Alternating 76 and 16-byte TLPs
     - 99.8%
   * - Alternating 20 and 36-byte TLPs
     - 100%
   * - 68-byte TLPs
     - 95.9%
   * - 12-byte reads with alternating RO from three ports (ports 3 and 7)
     - 44.5% (missed)

The reads figure is not held by the pool or the reader. A monitor of the
forwarded-request table, the pool and input 3's queues, run in a local build
of the top bench that is not part of the project, found that in every cycle in
which link 3 took nothing the next TLP toward it was already granted, in the
pool or in the egress. Nearly all of the 32 table entries belonged to reads
whose completion had already reached input 3 and was waiting to cross back to
its requester. The completions alternate RO, so each takes a cell of its own,
and input 3 moves them one cell per grant (see Limits in the switch
chapter). The table admits new reads only as fast as those completions leave,
which is less than half of what the link can carry.

Two completions per grant would not reach 95% either. Each 12-byte read
returns a 16-byte completion, so port 3's receive link spends 24 bytes of link
time for every 20 that its transmit link spends, and the reads can use at
most about 85% of the transmit link. The table then fills with completions
queued in the partner. The run leaves out every cycle in which 32 reads are
out on the link without their final completion, because the output offers no
non-posted credit to root-port inputs while its table is full (see Forwarded
peer requests in the interface specification). That count reaches at most 30
on port 3 and 29 on port 7, because the reads already granted toward the port
and waiting in its pool or egress hold entries too, so no cycle is left out
and the figure stays at 44.5%.

``tlp_out`` carries whole TLPs with ``valid`` and ``ready``. ``meta`` is set
from the header on every beat: ``dest`` is the output, ``cls`` the class,
``split`` the split size of the cell that holds the TLP's first beat, and
``ro``, ``ido``, ``order_id`` and ``poisoned`` are taken from the header.
``nbytes`` is 16 on every beat but the last. ``good`` is always 1.

Latency
~~~~~~~

A TLP whose last beat is on ``cell_in`` in phase 3 is released in phase 1 of
the next timeslot and chosen in phase 3. A TLP in a second short cell reaches
the FIFO four cycles after one in the head cell. When the output FIFO is empty, its
first beat is on ``tlp_out`` eight cycles after its last beat arrived, and the
egress adds two more before the data link layer sees it.

Output 8
--------

Release queues
~~~~~~~~~~~~~~

Output 8 keeps one release queue per class, and a unit goes into the queue of
its class. Posted units are never held by units of another class. A
non-posted or completion unit records, when it is released, the number of
posted units that its input has released to output 8 so far. It may leave only
when as many posted units of that input have left. Units of one class leave in
release order, so a read that waits for a posted write of its own input also
holds back the reads of other inputs behind it.

A unit is chosen only in a cycle where ``host_ready`` of its class is high. Its
first beat reaches ``tlp_out`` about five cycles later, and the bridge must then
take all its beats under ``ready`` without waiting for another class. A unit of
several cells is read to its end before another queue is chosen. Among the
classes that may start, the reader takes turns, starting after the class it
served last. A unit has left when its last beat is taken (or dropped), and
output 8 then returns its quota.

Quota ledger
~~~~~~~~~~~~

``wk_reasm_quota`` gives output 8 a credit ledger with a fixed quota of pool
cells per class. It drives ``wk_credit_if.ledger`` of output 8.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Class
     - Quota (cells)
     - Credits shown when full (header, data)
   * - Posted
     - 48
     - 48, 182
   * - Non-posted
     - 32
     - 32, 118
   * - Completion
     - 48
     - 48, 182

The quotas sum to the 128 cells of the pool, so a class that stays within its
quota always finds pool cells, whatever the other classes hold. A unit
reserves all of its cells from its class's quota with its first cell, and the
cells come back when the unit is dropped or has left output 8. A partial TLP
therefore holds cells that are already its own and always completes.

A unit of several packed TLPs takes one cell. A unit of one TLP with d data
credits takes (d + 5) / 4 cells, rounded down, which covers a 4 DW header, a
digest and a payload of up to 16d bytes. The largest TLP (32 data credits)
takes 9 cells.

The inputs compare their need in header and data credits, so a quota with C
cells left is shown to them as C header credits and max(0, 4C - 10) data
credits. With these figures no unit, and no pair of units in one two-cell
grant, passes the test unless its cells fit. A TLP of the largest size starts
only when 11 cells are left, and each quota holds two of them. ``mps`` is
always 512 bytes and the quota is never infinite. Claims work as on a root
port (see the egress chapter). A reservation that would take a quota below
zero raises ERR_UNCORR_INTERNAL.

Interface to the credit ledger
------------------------------

``wk_reasm_ledger_if`` connects each reassembly unit to the ledger of its output
(``wk_tl_egress`` at a root port, ``wk_reasm_quota`` at output 8). The ledger
keeps the reserved need of every unit still arriving, per input in grant order,
and the reassembly tells it what became of each unit.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Direction
     - Meaning
   * - ``unit_valid``, ``unit_src``, ``unit_drop``
     - out
     - The oldest unit of input ``unit_src`` is complete and kept, or dropped
       (``unit_drop``). Once per unit, in phase 1 or 3
   * - ``purge_valid``, ``purge_src``
     - out
     - Return every reservation still held for input ``purge_src``
   * - ``purge_busy``
     - in
     - The ledger is still returning them
   * - ``clear``
     - out
     - Drop every reservation of the port
   * - ``left_valid``, ``left_cls``
     - out
     - A released unit of class ``left_cls`` has left the pool
   * - ``refund_valid``, ``refund_cls``, ``refund_hdr``, ``refund_data``
     - out
     - A killed request of a kept unit was dropped. Its credits go back from
       consumed to available

Killed host requests
--------------------

A host request whose tag ended while it was queued in input 8 crosses with
``kill`` set on its first beat (see the switch chapter). That beat is always
on lane 0, because input 8 never puts the start of a host request in the
second cell of a grant, and the arrival stores no ``kill`` for lane 1. The bit is stored in
the beat sideband of the pool cell, and the unit is completed and released
like any other, so the other TLPs of a packed cell are kept. When the request
reaches the head of the output FIFO, the reader drops it whole without
offering a beat, frees its beats with the rest of the cell, and asserts
``refund_valid`` with one header credit of its class and the data credits of
its payload (one for a configuration write). The discard is reported on
``discard`` against port 8 with DISCARD_NONPOSTED. No error is raised. A
killed request that also has a flagged first beat is treated as a double-bit
error. Output 8 never receives host requests, so it never kills.

Containment
-----------

Blocked port
~~~~~~~~~~~~

While ``blocked[p]`` is set (from step 1 of a containment, and while the link
is down or a port reset flush runs), output p chooses no pool cell and offers
no new beat to its egress. A beat already offered is still handed over,
because the egress of a blocked port takes every beat. A TLP that had started
on ``tlp_out`` stays open until step 3 ends it. Released TLPs stay in the pool,
and step 3 drops and counts them.

Step 3
~~~~~~

Step 3 of a flush of port p starts when ``reasm_valid`` names p. Each
reassembly unit first waits until no grant toward it in the last 12 cycles
comes from p (at output p, no grant at all), so every cell that was granted has
arrived and been settled. It then acts in phase 3.

* Output p stops choosing cells and waits until its reader is idle. If the
  scrubber has flagged a word of its pool, it then walks the pool (see
  Double-bit errors). It returns every cell to the free list at once, sets the
  pool counter back to 128, empties its release queues and contexts and drops
  the contents of its output FIFO. A TLP already started on ``tlp_out`` is ended by one more beat
  with ``eop`` and ``nullify``. ``clear`` tells the egress to drop every
  reservation of the port.
* Every other output drops the context of input p if a unit from p is partial,
  and sends ``purge`` for p. Released TLPs from p are kept and leave normally.

``reasm_done[OUTPUT]`` is raised when the drop is done, the ledger has finished
its purge and every discard has been reported. It stays high while
``reasm_valid`` is held and drops with it.

Nothing in step 3 waits for the link or for the partner's credits, because the
egress of a blocked port takes a beat in every cycle. Each dropped TLP is
reported on its own, one per cycle, so the step takes longer the more TLPs it
drops.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Cycles from ``reasm_valid`` to ``reasm_done``, at most
   * - p
     - 32 + W + N, where N is the number of TLPs dropped at output p (at most
       521, which is 128 cells of four one-beat TLPs and nine partial units)
       and W the length of the pool walk (0 when no word is flagged, at most
       150)
   * - Any other
     - 48 + W, where W is the length of the walk of one partial TLP (0 when
       no word is flagged, at most 16)

Both bounds assume that ``reasm_valid`` rises no earlier than 13 cycles after
the last grant toward the output from p, which the sequencer's 64-cycle wait
after step 2 ensures.

When the sequencer raises ``reasm_force`` because the step has run past its
own bound, an output that is not yet done acts in the next phase 3 without
waiting for cells still on their way, output p drops a beat that its egress
has not taken and ends its FIFO without the nullified beat, and done rises
within 24 cycles while any discards still waiting are reported afterwards. An
output whose ``reasm_valid`` falls before it is done returns to idle and takes
the next request. Peer requests dropped at output p were entered in the
forwarded-request table when their cells arrived, so step 4 answers them.

A force also ends the pool walk. The TLPs that the walk has already found
are counted in DISCARD_UNCORR and the others in their class. A force that
comes before the walk has started leaves it out.

Double-bit errors
-----------------

A read of the pool that finds an uncorrectable error marks both beats of the
word. If the first beat of a TLP is marked, the TLP is dropped before anything
of it is offered. Otherwise ``nullify`` is raised from the first marked beat to
the last beat of the TLP, so the egress ends it nullified. Each case raises
ERR_UNCORR_INTERNAL once per TLP, with the header when the first beat was
good. A root port is then expected to be contained, which also restores its
credits (see the egress chapter). At output 8 the TLP is dropped or
nullified toward the host bridge in the same way.

Single-bit errors are corrected on the fly and reported on ``rd_sbe`` of the
scrub port of the bank.

Errors found by the scrubber
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A root-port output keeps one flag per cell and bank (256 flip-flops) that is
set when the scrubber of the bank reports a double-bit error in the word
(``scrub_dbe`` with ``scrub_addr``) and cleared by every write of the word.
The scrubber reads a word that a functional write overtakes as it was before
the write, so a report for a word written in the two cycles before it sets no
flag. A write in the cycle of the report wins. All flags are cleared when the
pool is reinitialized. Output 8 keeps no flags, because its port is never
contained and the reader finds the error in every TLP that it releases.

The report also leads to the containment of the port. When output p drops
its pool and a flag is set, ``wk_reasm_scan`` first walks the release queue
from its head to its tail and then the chain of every busy context, one cell
per cycle and one cycle to pick each context, using the links and the beat
sideband of the cells. A released TLP that has a valid beat in a flagged word is counted in
DISCARD_UNCORR of port p instead of in its class, and so is a partial TLP
whose chain holds such a beat. A flag on a word without valid beats, or on a
free cell, counts nothing. The walk changes no list and drops nothing itself.
It raises no ERR_UNCORR_INTERNAL, because the scrubber's report has already
raised the error for the word. Without a flag there is no walk, and step 3
takes no extra time.

At the containment of another port q, a root-port output with a flag set
walks only the chain of the partial TLP from input q before it drops it. If
the chain holds a valid beat in a flagged word, the TLP is counted in
DISCARD_UNCORR of this output's port, whose pool holds the error, instead of
in its class at port q.

A blocked port holds its output FIFO, so a TLP whose bad beat the reader has
already placed there may not reach the head before the pool is dropped. Such
a TLP has raised no error yet. The reader keeps a count of these TLPs per
class, and the drop moves them to DISCARD_UNCORR without an error. A TLP
that the reader has started and whose remaining cells are still in the pool
is left out of the walk when a bad beat of it was read, so it is counted only
once.

Discard reporting
-----------------

Every TLP that the reassembly drops is reported once on ``discard``, one per
cycle, with the port and the counter of the errors and containment chapter.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - TLP dropped
     - Port
     - Kind
   * - In a unit with a ``uerr`` beat, or that broke the cell rules
     - Input it came from
     - DISCARD_UNCORR
   * - Partial from input p at any output, at containment of p
     - p
     - Its class
   * - Partial from input q at root-port output p, at containment of q, with a
       valid beat in a word flagged by the scrubber
     - p
     - DISCARD_UNCORR
   * - Partial or released at output p, at containment or reset of p, and
       not in the row below
     - p
     - Its class
   * - Dropped or nullified for a double-bit error in the pool
     - This output (8 at the host port)
     - DISCARD_UNCORR
   * - Held at output p at containment of p, with a valid beat in a word
       flagged by the scrubber or a bad beat in the output FIFO
     - p
     - DISCARD_UNCORR
   * - Killed host request
     - 8
     - DISCARD_NONPOSTED

``contain.discard_pulse[OUTPUT]`` repeats ``discard.valid``.

Verification
------------

The switch_out testbench joins the crossbar, the nine reassembly units, the
eight egress units and the quota ledger. Its stimulus stands in for the inputs
and the scheduler. It segments TLPs into cells under the packing rules, grants
one input to each output per timeslot when the broadcast credits and pool space
allow it, adds the next cell of the same VOQ as a second cell when the class
matches, ``pool_two`` is set and the credits of both fit, and drives the cells
``XBAR_SEL_DELAY`` cycles after the grant, the second on lane 1. A
link partner model per root port receives the TLPs, checks that its credits are
never overrun and returns them with UpdateFC. A host bridge model takes output
8 with random ``ready`` and ``host_ready``. The testbench queues TLPs no
larger than the MPS of their output, as the inputs cut them, and the expected
TLPs are the ones it queued. The checkers ``wk_reasm_chk``, ``wk_tl_egress_chk`` and
``wk_tl_egress_field_chk`` are bound to the units. Among other rules,
``wk_reasm_chk`` asserts that bank 0 is never written in phase 1, that no second
read takes a phase 1 for which a scrub request was waiting, that a waiting
scrub request of bank 0 is answered within 12 cycles, and that step 3 ends
within 48 cycles plus one per discard the output reports meanwhile and one per
cycle of the pool walk. It also asserts that the walk ends within 150 cycles,
that a walk runs only at a root-port output, that the TLPs moved to
DISCARD_UNCORR never outnumber the released TLPs and the partial units of
their class, and that the reader never counts more than 12 TLPs with a bad
beat in its FIFO.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - Checks
     - Result
   * - ``random``
     - 3000 random TLPs between all ports with random MPS, RCB, link
       back-pressure and host class stalls, order per input and output,
       contents, idle state
     - Passes
   * - ``mps_discard``
     - 600 writes and completions at MPS 128, 256 and 512, a quarter of them
       above their port's MPS, which are dropped at the egress, counted as
       discards of their class without an error, and their credits given back
     - Passes
   * - ``discard``
     - Flagged beats in 10% of the TLPs, every flagged unit dropped and counted
       against its input
     - Passes
   * - ``pool_dbe``
     - Double-bit errors in the pool behind a started TLP (nullified), in a
       header word (dropped) and at output 8, then containment restores the
       credits
     - Passes
   * - ``ledger``
     - Counters wrapped more than twice, infinite classes, a lone reservation
       lowering the credits by its need in the next cycle, partner run dry,
       claims, a bad UpdateFC
     - Passes
   * - ``contain``
     - Containment of port 3 in mid-traffic, partial units dropped at every
       output, output 3 emptied, counts by port and class, port brought back
     - Passes
   * - ``host_order``
     - Posted writes and a completion pass a stalled read, a read and a
       completion wait for an earlier posted write of their input
     - Passes
   * - ``scrub``
     - Every word of all 18 banks scrubbed under traffic, single-bit upsets
       corrected
     - Passes
   * - ``reset``
     - Reset in mid-traffic, a grant in the first cycle after it
     - Passes
   * - ``two_cell``
     - ``random`` with a second cell in 80% of the grants that allow one
     - Passes
   * - ``two_cell_contain``
     - Containment of each root port in turn under traffic with two-cell
       grants
     - Passes
   * - ``two_cell_ledger``
     - ``ledger`` with two-cell grants, each reservation lowering the credits
       by the needs of both cells
     - Passes
   * - ``host_quota``
     - Every output 8 quota filled with partial TLPs of the largest size from
       all nine inputs while the host takes nothing. No TLP is left half
       across, each quota is full, the pool holds no more than the quotas
       took, and each class then drains while the other two stay stalled
     - Passes
   * - ``short_cells``
     - One-beat reads and writes from three inputs each to outputs 3 and 7,
       one TLP to a cell at output 3 and one or two at output 7, two-cell
       grants, scrub requests on bank 0 of output 3 every 200 to 300 cycles.
       Each output delivers at least 95% of two cells per timeslot over 2,000
       cycles, and every scrub request is answered within 12 cycles
     - Passes (992 and 1,391 TLPs in 2,000 cycles, longest scrub wait 7
       cycles)
   * - ``link_down``
     - The link of port 5 goes down four times in mid-traffic and takes
       nothing until it returns. Every TLP toward port 5 that did not reach
       the partner is counted once, by the egress or the reassembly, and the
       ledger equals the partner's new initial credits when idle
     - Passes
   * - ``pool_dbe_second``
     - A double-bit error in the bank 0 word of a short cell behind the head,
       read in the scrub cycle, drops only that cell's TLP and counts it
     - Passes
   * - ``contain_stalled``
     - Output 2's link takes nothing while packed one-beat TLPs fill its pool,
       then port 2 is contained. Step 3 ends within 40 + N cycles of
       ``reasm_valid`` for N dropped TLPs, and every TLP is counted
     - Passes (215 TLPs in 216 cycles)
   * - ``contain_forced``
     - The same, with ``reasm_force`` raised 20 cycles into the step. Every
       output is done within 64 cycles of the force, and the discards still
       waiting are counted afterwards
     - Passes
   * - ``pool_dbe_scrub``
     - Output 1's link takes nothing while six 256-byte writes wait in its
       pool. The scrubber finds a double-bit error in the bank 1 word of the
       last write, and port 1 is then contained. That write must be counted
       in DISCARD_UNCORR and the five others by class
     - Passes
   * - ``pool_dbe_scrub_packed``
     - Two packed cells of two 2-beat writes each wait behind two long
       writes. The scrubber finds errors in bank 0 of the first cell and bank
       1 of the second. Only the write with beats in each flagged word is
       counted in DISCARD_UNCORR, its partner by class
     - Passes
   * - ``pool_dbe_scrub_free``
     - The scrubber finds an error in a free cell whose sideband still shows
       the valid beats of an earlier write. At containment every held write
       is counted by class and none in DISCARD_UNCORR
     - Passes
   * - ``pool_dbe_scrub_partial``
     - Two 512-byte writes from inputs 0 and 4 are partial at output 1 when
       port 1 is contained. The one whose first cell holds a flagged word is
       counted in DISCARD_UNCORR, the other by class
     - Passes
   * - ``pool_dbe_fifo``
     - A write whose header word takes a double-bit error is read into the
       output FIFO behind other writes, where the blocked port holds it. It
       raises no error and is counted in DISCARD_UNCORR at containment
     - Passes
   * - ``pool_dbe_scrub_other``
     - The two partial writes of ``pool_dbe_scrub_partial``, but port 0 is
       contained. The write from input 0 with the flagged word is counted in
       DISCARD_UNCORR of port 1, and the write from input 4 completes
     - Passes
   * - ``pool_dbe_scrub_tail``
     - A five-cell write with errors in its first and third cells, the third
       flagged by the scrubber, is blocked after its first bad beat entered
       the output FIFO. The walk leaves its tail out, and the write is counted
       in DISCARD_UNCORR once
     - Passes
   * - ``pool_dbe_scrub_race``
     - A scrub read of a word with a double-bit error is overtaken by the
       write of a new cell, once in phase 0 and once in phase 1 of its
       arrival. The scrubber reports the old error after the write, and both
       held writes are counted by class
     - Passes

Every test ends with every pool empty, every reservation returned, every ledger
at the partner's initial credits and every quota full. In the tests that block
a port, the discards counted by its egress are added to those of its
reassembly unit before they are compared. The tests are run with
seed 1. ``host_quota``, ``host_order``, ``two_cell``, ``pool_dbe_fifo`` and
the ``pool_dbe_scrub`` tests also pass with seeds 2 to 5.

Limits
------

* A unit with a flagged beat is discarded whole. For a packed cell this drops
  the good TLPs that share the cell with the flagged one. The port of the
  flagged store is contained in any case.
* The per-cell state outside the banks (links, beat sideband, split size,
  class) is kept in flip-flops without SECDED, about 5,400 bits per output,
  and so are the 256 scrub flags of a root-port output.
* One chain waits in the drop register for phase 3. If both cells of one
  grant break the cell rules, the chain of the first is not recovered until
  the pool is reinitialized. Both are reported as ERR_UNCORR_INTERNAL.
* Discard records are reported one TLP per cycle from a four-entry queue.
  Flagged packed cells arriving on both lanes in every timeslot outrun it,
  which raises ERR_UNCORR_INTERNAL.
* Output 8 keeps no scrub flags, so a partial TLP that it drops at the
  containment of its input is counted in its class even when the scrubber
  has found an error in its chain.
* A flag set while the walk runs is not seen in the cells already walked.
