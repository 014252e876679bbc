Scrubber
========

``wk_scrub`` paces the background scrubbing of every SECDED memory in the
block and keeps the error and upset logs that the block registers show. Each
memory keeps its own scrub pointer inside ``wk_ecc_ram``. The scrubber only
decides when each memory may take its next word, and it counts what comes
back.

Pacing
------

A free-running counter of ``INTERVAL`` = 1024 cycles raises one request to
every memory at the end of each interval while SCRUB_CONTROL.ENABLE is set. A
request is held until the memory answers, which it does in the first cycle
that its owner leaves free. The largest memory has 512 words, so a memory that
is answered within each interval is covered in 512 x 1024 = 2^19 cycles, half
the specification's limit of 2^20 cycles. Every owner's access schedule leaves
at least one free cycle in four, so the answer comes within a few cycles even
under full traffic. A request that is still waiting when the next interval
ends stays a single request, so a memory starved of free cycles slows its own
pass and no other.

A pass ends when every memory has scrubbed as many words as it holds since the
previous pass ended. Each memory has a word counter for this, and SCRUB_PASSES
counts the passes.

Logging
-------

Events are registered first, so the logs add two cycles of latency and never
sit on a memory's timing path.

.. list-table::
   :header-rows: 1

   * - Register
     - Source
     - Update
   * - ECC_CORRECTED
     - Scrub answers with a corrected word, and functional reads that
       corrected a lane
     - Adds every event of the cycle, counted in groups of nine memories
   * - ECC_UNCORRECTABLE
     - Scrub answers that report a double-bit error, and functional reads
       with a double-bit error
     - Adds every event of the cycle
   * - ECC_LAST
     - The lowest-numbered memory with an event in the cycle
     - Overwritten by each new event, with the word address of the scrubbed or
       functionally read word
   * - UPSET_STATUS
     - Every TMR group of every source
     - One sticky bit per group, cleared by writing one
   * - UPSET_COUNT
     - Every TMR group of every source
     - Adds every disagreement of the cycle
   * - UPSET_LAST
     - The lowest-numbered source and group with a disagreement in the cycle
     - Overwritten by each new disagreement

A double-bit error found by scrub and any TMR disagreement also pulse the
interrupt causes SCRUB_UNCORRECTABLE and UPSET.

Each memory belongs to a port (``RAM_PORT``), and the scrubber raises that
port's errors two cycles after the event. Every corrected word, found by scrub
or by a functional read, raises ERR_CORR_INTERNAL. A double-bit error found by
scrub raises ERR_UNCORR_INTERNAL, so it contains a root port as a double-bit
error on a functional read does. A functional read's double-bit error is
raised by the unit that read the word and not again here. On the host port the
uncorrectable error sets HOST_ERROR, and one in the free list, link or
descriptor memory of input 8 reinitializes input 8 as a functional read of
that memory does.

A word with a double-bit error is not written back, so it keeps the error
until its owner writes it again. A link or descriptor of a cell that is not
reused, a free-list word above the reach of the stack, or a pool or replay
word that is not reused can keep it for many passes. Each memory reports such
a word to the scrubber once (see SECDED RAM in `Primitives <prim.rst>`_).
The passes that find it again count nothing, change no log and raise no error,
so the port is contained, or input 8 reinitialized, once per upset. A new
upset of the word after a write, or a double-bit error in another lane of it,
is reported again.

Each memory keeps four such words. When five or more words of one memory hold
a double-bit error that no write has removed, those found after the first four
are reported on every pass, as if nothing were kept, until a write to a kept
word frees its entry. Each pass then counts them in ECC_UNCORRECTABLE again
and contains the root port, or reinitializes input 8, again.

Start-up
--------

Memory contents are undefined after power-up and survive a reset. A word that
its owner has not written since power-up can hold any pattern, so a scrub of
it may report a double-bit error that no upset caused. The owners therefore
write every word during the initialization that follows a reset, before the
scrubber's first request, which comes at the end of the first interval.
