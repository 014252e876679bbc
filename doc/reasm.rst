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
     - Scrub
     - Write beats 2 and 3 of the previous second cell
     - The previous second cell joins its chain and its unit is settled. A
       unit completed by the first cell is appended to its release queue, or
       its chain is returned to the free list
   * - 2
     - Write beats 0 and 1 of the first cell
     - Read (reader)
     - The reader takes the head cell of its queue and frees it. A unit
       completed by the second cell is released or returned in the same cycle
   * - 3
     - Write beats 0 and 1 of the second cell
     - Scrub
     - A dropped chain returns to the free list. The reader picks the queue
       it serves next

The links are flip-flops with two write ports, so a chain and a release, a
chain and a return, or a taken cell and a returned unit can meet in one cycle.
Each bank keeps one free cycle per timeslot for scrubbing while two cells
arrive in every timeslot, and two when grants move one cell.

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

The reader reads one cell per timeslot. It chooses a queue in phase 3, takes
that queue's head cell and reads bank 0 in phase 0, and reads bank 1 and frees
the cell in phase 2. The choice and the lookup of the cell sit in different
cycles to keep each of them to one 128-way selection. The valid beats go into a
12-beat output FIFO, one beat per cycle from phase 2 to phase 1. A queue is
chosen only when the FIFO has room for all the beats already on their way and
four more, so a stream of full cells leaves at one beat per cycle. Every TLP of
a packed cell leaves from one read.

``tlp_out`` carries whole TLPs with ``valid`` and ``ready``. ``meta`` is set
from the header on every beat: ``dest`` is the output, ``cls`` the class,
``split`` the split size of the cell that holds the TLP's first beat, and
``ro``, ``ido``, ``order_id`` and ``poisoned`` are taken from the header.
``nbytes`` is 16 on every beat but the last. ``good`` is always 1.

Latency
~~~~~~~

A TLP whose last beat is on ``cell_in`` in phase 3 is released in phase 1 of
the next timeslot and chosen in phase 3. When the output FIFO is empty, its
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

``wk_reasm_quota`` gives output 8 a credit ledger with a fixed quota per class.
It drives ``wk_credit_if.ledger`` of output 8.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Class
     - Header credits
     - Data credits
   * - Posted
     - 16
     - 288
   * - Non-posted
     - 16
     - 16
   * - Completion
     - 16
     - 288

A posted or completion quota holds nine partial TLPs of the largest size (one
header and 32 data credits each). A reservation lowers the quota of its class
in the next cycle. The quota comes back when the unit is dropped, or when it
has left output 8, so the credits of a TLP cover the pool cells it holds.
``mps`` is always 512 bytes and the quota is never infinite. Claims work as on
a root port (see the egress chapter).

A two-cell grant reserves the credits of every TLP that starts in either cell
in the same cycle. A stalled non-posted class holds at most 16 single-cell
requests in the pool, which leaves room for the posted and completion classes.
The reverse is not guaranteed, because the quotas are kept in credits and not
in cells. Sixteen posted writes of 4k + 3 data credits each take k + 2 cells,
so the posted quota can hold 92 cells, the completion quota 88 (16 completions
of 4k + 4 data credits) and the non-posted quota 16, which is 196 cells
against a pool of 128. If the CPU stops taking read data for good, completions
up to their quota can fill the pool enough to hold back posted writes.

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
on lane 0, because the second cell of a grant continues the TLP of the first,
and the arrival stores no ``kill`` for lane 1. The bit is stored in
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

Step 3 of a flush of port p starts when ``reasm_valid`` names p. Each
reassembly unit first waits until no grant toward it in the last 12 cycles
comes from p (at output p, no grant at all), so every cell that was granted has
arrived and been settled. It then acts in phase 3.

* Output p stops choosing cells, waits until its reader is idle and then
  returns every cell to the free list at once, sets the pool counter back to
  128, empties its release queues and contexts and drops the contents of its
  output FIFO. A TLP already started on ``tlp_out`` is ended by one more beat
  with ``eop`` and ``nullify``. ``clear`` tells the egress to drop every
  reservation of the port.
* Every other output drops the context of input p if a unit from p is partial,
  and sends ``purge`` for p. Released TLPs from p are kept and leave normally.

``reasm_done[OUTPUT]`` is raised when the drop is done, the ledger has finished
its purge and every discard has been reported. It stays high while
``reasm_valid`` is held and drops with it.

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
   * - Partial or released at output p, at containment of p
     - p
     - Its class
   * - Dropped or nullified for a double-bit error in the pool
     - This output (8 at the host port)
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
``wk_tl_egress_field_chk`` are bound to the units.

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

Every test ends with every pool empty, every reservation returned, every ledger
at the partner's initial credits and every quota full. The tests are run with
seed 1.

Limits
------

* A unit with a flagged beat is discarded whole. For a packed cell this drops
  the good TLPs that share the cell with the flagged one. The port of the
  flagged store is contained in any case.
* The per-cell state outside the banks (links, beat sideband, split size,
  class) is kept in flip-flops without SECDED, about 5,400 bits per output.
* One chain waits in the drop register for phase 3. If both cells of one
  grant break the cell rules, the chain of the first is not recovered until
  the pool is reinitialized. Both are reported as ERR_UNCORR_INTERNAL.
* Discard records are reported one TLP per cycle from a four-entry queue.
  Flagged packed cells arriving on both lanes in every timeslot outrun it,
  which raises ERR_UNCORR_INTERNAL.
