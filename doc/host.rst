Host port
=========

The host port joins the CPU and host memory to the crossbar. It is formed by
the host bridge (``wk_host_bridge``) and the completion tracker
(``wk_cpl_tracker``). The bridge has an AXI4 subordinate for CPU requests, an
AXI4 manager for inbound DMA, and the crossbar's port 8, feeding input 8 of
the VOQ stores and taking the TLPs released at output 8. The tracker holds the
64 tags of host requests and is described here only through its interface to
the bridge.

The host bridge is bus 0, device 0, function 0. Its ID, 0x0000, is the
requester ID of every request it sends and the completer ID of every
completion it generates. Device 0 on bus 0 is served by ``wk_cfg`` like the
rest of bus 0. Root port p is bus 0, device p + 1.

Both AXI interfaces are 128 bits wide. Byte k of a beat is bits [8k+7:8k],
and a beat carries the bytes of the 16-byte aligned block its address falls
in.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous active-low reset
   * - ``enable``
     - in
     - Every memory of the block is initialized. The subordinate accepts no
       address or write data before it, and the manager takes no R beat or
       B response
   * - ``s_axi_*``
     - sub
     - AXI4 subordinate for CPU requests, 8-bit IDs, named as on ``wk_rc``
   * - ``m_axi_*``
     - mgr
     - AXI4 manager for inbound DMA and MSI writes, 5-bit IDs
   * - ``to_voq``
     - ``wk_tlp_if.src``
     - TLPs into input 8
   * - ``voq_ret``
     - ``wk_credit_ret_if.ingress``
     - Credits of input 8 returned by its VOQ store
   * - ``from_reasm``
     - ``wk_tlp_if.dst``
     - TLPs released at output 8
   * - ``host_ready[3]``
     - out
     - Per class (posted, non-posted, completion), output 8 may start a TLP
   * - ``msi``
     - ``wk_tlp_if.dst``
     - MSI write TLPs to be sent into input 8
   * - ``tag``
     - ``wk_tag_if.bridge``
     - Tag allocation, completion lookup, tag end events and requests
       dropped toward a blocked port
   * - ``mmio``
     - ``wk_mmio_if.host``
     - Bus 0 configuration and block register accesses to ``wk_cfg``
   * - ``route[8]``
     - ``wk_port_cfg_if.route``
     - Windows, bus ranges, memory enable and MPS of each root port
   * - ``contain``
     - ``wk_contain_if.unit``
     - ``blocked`` of each root port, and ``discard_pulse[8]`` for each
       request dropped because its tag ended (see `Host input`_). The done
       bits are driven low
   * - ``discard``
     - ``wk_discard_if.src``
     - Memory writes of CPU bursts dropped for a blocked root port, each with
       that port and DISCARD_POSTED
   * - ``scrub``
     - ``wk_scrub_if.ram``
     - Scrub slot of the read buffer
   * - ``dma_scrub``
     - ``wk_scrub_if.ram``
     - Scrub slot of the DMA read-data buffer
   * - ``err``
     - ``wk_err_if.src``
     - Error events of port 8, and unexpected completions
   * - ``err_port``
     - out
     - Root port that sent the completion of an ERR_UNEXPECTED_CPL event on
       ``err``, valid with it
   * - ``dma_err``
     - ``wk_err_if.src``
     - ERR_COMPLETER_ABORT of DMA reads, with the header of the CA completion
   * - ``dma_err_port``
     - out
     - Root port of the requester of an event on ``dma_err``, valid with it
   * - ``stale_count``
     - out
     - Stale R beats, stale B responses, stale reads dropped before AR and
       stale completions dropped in the previous cycle (two places), 3 bits,
       registered
       (see `Epochs`_)

Address map
-----------

The subordinate decodes every address as follows. The ECAM and register
windows take precedence over the root port windows.

.. list-table::
   :header-rows: 1

   * - Address
     - Target
   * - ``ECAM_BASE`` to ``ECAM_BASE + ECAM_SIZE - 1`` (0xE000_0000, 256 MB)
     - Configuration space. Bus 0 is served by ``wk_cfg``. A bus inside the
       secondary to subordinate range of root port p becomes a configuration
       request to port p, of Type 0 on its secondary bus and of Type 1 above
       it
   * - ``REG_BASE`` to ``REG_BASE + REG_SIZE - 1`` (0xDFFF_0000, 64 KB)
     - Block registers in ``wk_cfg``
   * - Root port p's memory window or prefetchable window, while its Memory
       Space Enable is set
     - Memory requests to port p. Where windows overlap, the lowest port wins
   * - Anything else
     - DECERR

The ECAM offset gives bus [27:20], device [19:15], function [14:12] and
register [11:2]. Bus 0 and the register window are reached through
``wk_mmio_if`` with the offset in ``addr`` and ``ecam`` set for bus 0.

The outcome of each kind of access is given below. "All ones" is read data
of 0xFFFF_FFFF in every dword of every beat.

.. list-table::
   :header-rows: 1

   * - Access
     - Write
     - Read
   * - Root port window
     - Memory writes, OKAY
     - One memory read request or several (see CPU reads)
   * - Root port window of a blocked port
     - Discarded, OKAY. Each memory write counted in DISCARD_POSTED of the
       port (see CPU writes)
     - SLVERR, all ones
   * - ECAM, forwarded to a root port
     - Configuration write. OKAY on SC, SLVERR on any other status,
       poisoned completion or timeout
     - Configuration read. Data on SC, all ones with OKAY otherwise
   * - ECAM, bus in no root port's range
     - Ignored, OKAY
     - All ones, OKAY
   * - ECAM, Type 0 to a device other than 0, or a blocked port
     - SLVERR
     - All ones, OKAY
   * - ECAM bus 0, register window
     - ``wk_cfg`` write, SLVERR when ``rsp_err``
     - ``wk_cfg`` read, SLVERR and all ones when ``rsp_err``
   * - ECAM or register window, burst of more than one beat or AXI size
       above 4 bytes
     - SLVERR, nothing written
     - SLVERR, all ones
   * - Unmapped
     - DECERR
     - DECERR, all ones

A configuration or register access reads or writes the dword at address bits
[3:2], with the strobes of that dword (writes) or the byte enables of the
AXI size (reads). A read returns that dword in all four dword lanes of the
beat.

CPU writes
----------

Bursts are taken in AW order and their memory writes enter input 8 in that
order. Write responses of one ID are returned in AW order. A response of
another ID may pass them once its own burst is done, so a configuration write
that waits for its completion holds back only the responses of its own ID.
Among responses that are ready together, the lowest of the 16 response
entries goes first.

Each W beat stands for the 16-byte block that its beat address falls in, and
only the strobes of its active lanes count. Consecutive narrow beats of an
INCR or WRAP burst that climb through one block are first collected into one
view of that block, so each block reaches the splitter once. The strobed
bytes are then taken in beat order, and each run of consecutive addresses
becomes one memory write, cut at every 512-byte boundary. A run continues
from one dword into the next only from byte 3 into byte 0, so a dword whose
strobes have a gap ends one write and starts another. A memory write
therefore never holds more than 512 bytes and never crosses a 4 KB boundary.
Its First DW BE and Last DW BE mark its first and last byte (Last DW BE is 0
for a write of one dword). A FIXED burst gives one write or more per beat,
the wrap point of a WRAP burst starts a new write, and a burst with no strobe
set sends nothing.

The splitter closes at most one write per cycle, and a beat with two gaps in
one dword takes one cycle per write it ends.

Memory writes use a 3 DW header below 4 GB and a 4 DW header above, with TC
0, RO 0, tag 0, and IDO equal to IDO Request Enable of the target port. Their
sideband is the target port, class posted, the same IDO and order ID 0x0000.

The write response of a burst is returned only after the last memory write
of the burst, and every memory write of the earlier bursts, has been
accepted by input 8 (the end beat's valid and ready). A configuration write
takes a tag and answers once its completion arrives or the tag ends. A
register or bus 0 write answers when ``wk_cfg`` responds.

The blocked state of the target port is sampled once per burst, when the
burst is decoded on leaving the address register. A burst decoded while its
port is blocked is taken through the splitter like any other, at one view or
one closed write per cycle, but nothing is sent. Each memory write that it
would have made is reported on ``discard`` in the cycle after it closes, so
DISCARD_POSTED of the port rises by the number of writes that the splitting
rule gives, and a burst with no strobe set counts nothing. Its response is
OKAY and does not wait for earlier writes to enter input 8. The burst is discarded even if
the port reopens before its W data arrives. A burst decoded before its port
was blocked sends its writes to input 8, which discards each one that arrives
while the port is still blocked and counts it in the same counter. Every
write of a burst is therefore either sent or counted at its port, and
HOST_DISCARDS takes none of them.

CPU reads
---------

Each read burst takes a read slot (64 in all) and is turned into requests as
follows. INCR bursts must not cross 4 KB, as AXI requires. A read burst that
does, or that uses a size above 16 bytes or the reserved burst type, is
answered SLVERR with all ones.

.. list-table::
   :header-rows: 1

   * - Burst
     - Requests
   * - INCR of 16-byte beats, or any single beat
     - One memory read of the bytes from the start address to the end of the
       last beat, up to 4096 bytes
   * - WRAP of 16-byte beats
     - One memory read of the whole aligned wrap container. The beats return
       in wrap order from the read buffer
   * - Narrow INCR of more than one beat
     - One memory read of the bytes from the start address to the end of the
       last beat. The beats play back from the read buffer
   * - Narrow WRAP
     - One memory read of the whole aligned wrap container (the size times
       the beat count). The beats play back from the read buffer in wrap
       order
   * - FIXED of more than one beat
     - One memory read per beat, each of the bytes of its beat and each with
       its own read slot

A memory read covers whole dwords, with First and Last DW BE marking the
first and last byte wanted. It uses a 3 DW header below 4 GB and a 4 DW
header above, and carries IDO as memory writes do. Its tag comes
from the tracker, with byte count and lower address of the first
completion. The bytes of an R beat outside the bytes of its read, including
the unwanted bytes of the first and last dword, are returned as zero.

R data for one ID returns in AR order. The oldest outstanding read of an ID
streams its completion data to R as it arrives. A read that is issued behind
another read of the same ID, every WRAP read and every narrow read of more
than one beat reserves its length in the read buffer before its request is
sent. The AR handshake of such a burst, and of a FIXED burst of more than one
beat, waits until the bursts taken before it have their read slots and the
buffer has its room (one word per beat for a FIXED burst). Every other burst
is taken on AR at once. A narrow beat played back from the buffer carries
only its active lanes, and its other bytes are zero. It plays back
from the buffer once all its data has arrived and every earlier read of its
ID has finished on R. Beats of different IDs may interleave beat by beat.
64 reads with different IDs can be outstanding at once.

The read buffer is 16 KB, 512 words of 32 bytes, in a SECDED memory. A
buffered read reserves every 32-byte aligned block that its bytes touch, up
to 128 words. Space is handed out in a ring and reclaimed in allocation
order. The size of each reservation is kept in a second ring with one record
per read slot. A finished read leaves its record in place until every older
record has been reclaimed, so that ring can fill while read slots are free.
While it is full, a buffered read waits for a record as it waits for words,
both at its AR handshake and at slot allocation.

Completions of one request must end on read completion boundaries of 64
bytes or more, as the specification requires. The bridge writes whole
buffer words and relies on this.

A read ends in error when a completion carries a status other than SC or has
EP set, or when its tag ends. Every beat of the burst returned from then on
carries all ones, with SLVERR for a memory read and OKAY for a configuration
read. Beats already returned keep their data. A buffered read returns no
beat before it has ended, so an error there affects the whole burst. A
double-bit error found when a buffered word is read back returns the beats of
that word as SLVERR with all ones.

Host input
----------

Input 8 takes TLPs from three sources, CPU requests, inbound read
completions and MSI writes, in round robin per TLP. CPU requests alternate
between the write and read paths. A TLP starts only when its class has the
credits, so each source keeps its own share of the input's store. Input 8
gets the credits that a root port advertises, for which the store pools are
sized (``ADV_*`` in ``wk_pkg``). At most one new TLP enters in any two
consecutive cycles. A CPU request that holds its tag and its class's credits
therefore waits at input 8 for at most one inbound read completion (33 beats)
and one MSI write, whatever the load of DMA reads, which is about 40 cycles at
input 8's intake of one cell per timeslot. Inbound read completions never use
the credits of the CPU's classes.

.. list-table::
   :header-rows: 1

   * - Class
     - Sources
     - Header credits
     - Data credits (16 bytes)
   * - Posted
     - CPU memory writes, MSI writes
     - 64
     - 512
   * - Non-posted
     - CPU reads, configuration requests
     - 64
     - 32
   * - Completion
     - Inbound read completions
     - 64
     - 512

A TLP takes one header credit and a data credit per 16 bytes of payload. The
credits come back on ``voq_ret``. MSI writes arrive on ``msi`` as whole TLPs
with their sideband and enter input 8 unchanged.

A request that needs a tag takes it as it is loaded into the bridge's output
register. The bridge places the tag in byte 6 of the header. If the tag ends,
or the request's port is blocked, while the request is still in that
register, the request is dropped there and never enters input 8. A request
dropped because its tag ended is counted in HOST_DISCARDS. A request
toward a blocked port is not presented to input 8 at all. The bridge raises
``drop_valid`` with its tag in the cycle it drops it, and the tracker ends
the tag (see `Completion tracker <tracker.rst>`_), so the request gets the
error response of a containment end. This covers a request that takes its tag
after the tags step of its port, such as a later beat of a FIXED burst
decoded before the port was blocked.

Output 8 and the manager
------------------------

Output 8 releases whole TLPs with ``meta.cls`` and starts a TLP of a class
only while ``host_ready`` is set for it. Posted is always ready. Non-posted
is ready while at most 10 requests wait in the bridge's read pool of 24, which
leaves room for the 10 requests of earlier units that may be on their way
and a packed unit of 4. Completion is ready while at most 4 beats wait in
the completion path's 48-beat queue and at most 7 of its 24 result entries
are in use. When output 8 starts a completion, up to 10 beats and TLPs of
earlier completions may still be on their way, and the largest completion is
33 beats, so every completion that output 8 starts is taken whole even when
R is stalled. Output 8 waits for the bridge in the middle of a unit only
when the write channels hold back a posted write, so a stalled AR or R
channel holds back only its own class. Tag end events and register read data wait
while more than 7 result entries are in use. Output 8 names the input that sent each TLP in ``meta.src``, and the
bridge takes the source port from it, never from a requester or completer ID,
because a device may send before its bus number is programmed. Every path
takes a TLP up to its last beat (``eop``) rather than counting beats from its
Length, because a digest after the payload can fill a beat of its own.

Posted memory writes become one AXI write burst each, with AWID equal to
the input, 16-byte aligned AWADDR, 16-byte beats, INCR, and strobes from the
byte enables. Writes of one input complete in order because they share an
ID. At most 16 writes of one input wait for B at a time. Other posted TLPs
are dropped.

A memory read request from input i is not sent on AR until every posted
write taken from input i before it has received its B response. With IDO set
it waits only for those writes whose requester ID has the same order hash
(the exclusive-or of the eight 2-bit fields of the ID). A completion of a CPU
request from input i waits in the same way before its data reaches R or the
read buffer, with IDO comparing its completer ID.

A read from root port i uses ARID 16 + i. A read is split into bursts at 4
KB boundaries, which keeps every burst within 256 beats. Reads of every input
are outstanding on AR together, and a read never waits for the reads of
another input. The subordinate may return the bursts of different ARIDs in
any order and interleave their beats, because the bridge stages all DMA read
data (see `DMA read-data buffer`_).

Reads wait in a pool of 24 entries, kept as one list per input, and the reads
of one input leave in the order output 8 released them. Of the inputs whose
oldest read may go, because its earlier writes have their B responses or it
is stale, the one whose read was released first sends it, one read at a time.
While no read waits for B responses the reads therefore leave in release
order, and a read that waits for the B responses of its own input holds back
only the later reads of that input. The read chosen keeps its place while it
waits for a read slot or buffer space, so space is granted in that order and
a long read is never starved by short ones. Output 8 starts a read only while at most 10
reads wait in the pool, so when more than 10 reads of inputs whose writes are
still unanswered fill it, the reads of other inputs wait at output 8 until
those B responses return.
The data returns as completions to the requester's port, with that port's MPS
and RCB. Data that fits within one MPS of its first dword goes as one
completion, as an egress port sends a completion that needs no split, because
fewer completions use the link better. Longer data is cut as an egress port
splits a completion. The first completion ends at the largest multiple of the
RCB that is not above its first dword plus the MPS, and every later one is one
MPS long, except the last. A 512-byte read at 44h toward a port at MPS 512 is
therefore answered with one completion, and at MPS 256 and RCB 64 with
completions of 252, 256 and 4 bytes.

.. list-table::
   :header-rows: 1

   * - Completion field
     - Value
   * - Completer ID, requester ID, tag
     - 0x0000, and those of the request
   * - Status
     - SC, or CA for SLVERR and UR for DECERR
   * - Byte count
     - Bytes of the request not yet returned
   * - Lower address
     - Address bits [6:0] of the first byte it returns
   * - Attributes
     - RO and IDO of the request, TC 0
   * - Sideband
     - Destination the requester's port, class completion, split that
       port's MPS

A completion is sent only when all its data is in the buffer and has been
read back. The first R beat with SLVERR or DECERR ends its own read. The
completion that would carry that beat is sent without data and with the
error status, and nothing more is sent for that request. Reads of other
inputs, and later reads of the same input, carry on. A non-posted request
other than a memory read gets a UR completion with byte count 4.

DMA read-data buffer
--------------------

R data is written into a 16 KB buffer of 512 words of 32 bytes in a SECDED
memory (``wk_ecc_ram``, memory kind ``MEM_DMABUF``). It is initialized after
reset and scrubbed through ``dma_scrub`` like the other memories, and RREADY
stays low until its initialization has ended.

Each read takes one of 32 read slots and reserves the buffer words of all its
beats (half its beat count, rounded up) when its first burst is pushed toward
AR. The read whose turn it is waits while no slot or too few words are free.
Because the space is reserved in advance, RREADY is high in every cycle after
initialization. Slots and words are handed out in a ring and reclaimed in
allocation order, once all beats of a read have arrived and its last
completion has been read from the buffer. Space that a later read has freed
is not reused before every read allocated ahead of it has been reclaimed, so
a read whose R data comes late holds up new reads that need that space. The
wait of a new read is bounded by the time the oldest outstanding read still
needs for its R beats and for input 8 to take its completions and those
ahead of them. It never depends on a B response or on reads allocated later.

Each input has an arrival cursor. An R beat is steered by its ARID to the
cursor of its input, which names the oldest read of that input still
receiving beats and the beat index within it. Beat k of a read is written to
half k mod 2 of word k / 2 of the read's space, and an even beat waits in a
register of its input until the odd beat joins it or the read ends. RLAST is
not used, because the cursor counts beats.

Each input also has an emission cursor, at the oldest read of that input that
still owes completions. An input is ready when the beats that its next
completion can need have arrived (those up to one MPS beyond its current
byte), when its read has received all beats, or when it has failed or become
stale. A picker takes ready inputs in round robin, one completion at a time,
and cuts the completion as given above. Completions of one input therefore
leave in request order and in address order, while completions of different
inputs interleave by whole TLPs. The completion's words are read from the
buffer into a 20-entry staging queue, and its header goes only once all its
beats are staged, so input 8 always receives it whole. A double-bit error in
a word that a completion carries sets EP in that completion and raises
``ERR_UNCORR_INTERNAL``. A single-bit error is corrected and raises
``ERR_CORR_INTERNAL``.

The buffer port gives R writes priority over completion reads, and the
scrubber takes cycles in which neither uses it. While the scrubber waits,
completion reads wait too, because R writes cannot be held back. The
scrubber then finds its read and write-back cycles within a few cycles (7 at
most in ``in_interleave``). R delivers at most one word
write every cycle, and the reads are bounded by input 8's intake, which takes
one cell per timeslot. A completion of 128 bytes at MPS 128 takes three cells,
so inbound read data enters input 8 at up to about 4.1 GB/s, and at up to 4.9
and 5.5 GB/s at MPS 256 and 512, against the 6.1 GB/s that R carries.

Epochs
~~~~~~

Containment or a reset of root port p ends an epoch of input p and makes
every manager read and write of input p outstanding at that moment stale. The
bridge sees this as the rising edge of ``contain.blocked[p]``, registered
once. From then on:

* every read slot of input p is stale. Its R beats are consumed and counted
  and not written, and no completion is built from it,
* a completion of input p that was built before the closure and has not yet
  entered input 8 is marked. A marked completion, or any completion of input
  p while port p is blocked, is dropped and counted when it comes to be
  formatted. A marked completion that has already been formatted enters input
  8 while port p is still blocked, and input 8 discards it. If port p reopens
  first, the completion is dropped with its beats at the host input's output
  register and counted,
* a read of input p still in the read pool, or taken from output 8 while port
  p is blocked, is dropped before AR and counted,
* the B responses of the writes of input p already taken from output 8 are
  counted as stale. They still complete the write order of input p, so a
  later read of input p still waits for them.

New requests of input p may issue on ARID 16 + p and AWID p behind the stale
ones, because AXI keeps the responses of one ID in order. The count of stale
responses, dropped reads and dropped completions is reported on
``stale_count`` (up to five in a cycle) and counted in the block register
HOST_STALE. Every waiting read, completion and formatted beat carries its own
stale mark, which the closure sets, so a wait through any number of closures
of its port is handled as a wait through one.

Tag interface
-------------

The host bridge and the completion tracker meet on ``wk_tag_if`` (modports
``bridge`` and ``tracker``). The bridge takes a tag for every memory read and
configuration request it sends toward a root port, looks up every completion
of a CPU request, and is told about every tag that ends without a
completion. The VOQ of input 8 watches the end events through modport
``voq``.

The tag field of a request is 8 bits. Bits [5:0] are the tag index and bits
[7:6] the generation.

Allocation
~~~~~~~~~~

``alloc_valid`` and ``alloc_ready`` form a handshake. While ``alloc_ready`` is
high, ``alloc_tag`` holds the tag that the next transfer will take. The tracker
drops ``alloc_ready`` when no tag is free and keeps it low during reset and
until its tag state is initialized. The bridge raises ``alloc_valid`` only in
a cycle in which ``alloc_ready`` is high, so ``alloc_ready`` must not depend
on ``alloc_valid``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``alloc_config``, ``alloc_write``
     - Request kind: memory read (0, 0), configuration read (1, 0) or
       configuration write (1, 1)
   * - ``alloc_port``
     - Root port the request is sent to
   * - ``alloc_byte_count``
     - Byte count that the first completion must carry, 0 meaning 4096.
       It is 4 for configuration requests
   * - ``alloc_lower_addr``
     - Address bits [6:0] of the first enabled byte of a memory read, 0 for
       configuration requests
   * - ``alloc_ctx``
     - Bridge context (the read slot, or the write response entry of a
       configuration write), returned unchanged with the result or end
       event. The tracker never interprets it

Lookup and result
~~~~~~~~~~~~~~~~~

The bridge sends every completion that output 8 releases to it to the
tracker with a ``lookup_valid`` and ``lookup_ready`` handshake, as its
header arrives. The lookup carries the completion's tag, requester ID,
completer ID, status, EP bit (``lookup_poisoned``), byte count, lower address
and length. ``lookup_length`` is the header's length field for a completion
with data and 0 for one without. ``lookup_port`` is the root port named by
the completer ID, as for TLPs at output 8.

The tracker answers each lookup with one ``result_valid`` pulse, in lookup
order, at least one cycle after the lookup transfer. Results cannot be
back-pressured, so the bridge limits its own outstanding lookups.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``result_match``
     - The tag is in use with this generation, the requester ID is the host
       bridge's, the completer port is the request's port, and the byte
       count and lower address are the ones expected next
   * - ``result_final``
     - The request ends with this completion, either with its last data or
       with an error
   * - ``result_error``
     - The request ends in error, because its status is not SC or EP is set
   * - ``result_config``, ``result_write``, ``result_ctx``
     - The values given at allocation

A completion without a match is dropped by the bridge and reported as an
unexpected completion. A matching completion that is not final keeps the tag
in use and advances its expected byte count and lower address.

Entry into input 8
~~~~~~~~~~~~~~~~~~

The bridge raises ``enter_valid`` for one cycle with ``enter_index``, bits
[5:0] of the tag, when input 8 takes the first beat of a request that carries
a tag. The tracker keeps that index out of allocation until the request has
left input 8 (see `Completion tracker <tracker.rst>`_).

End events
~~~~~~~~~~

A tag ends without a completion when it times out or when containment of its
port ends it. ``end_ready`` is a level from the bridge that says it can take
an end event in this cycle. The tracker raises ``end_valid`` for one cycle,
only in a cycle in which ``end_ready`` is high, and the event is taken in that
cycle. ``end_timeout`` is 1 for a timeout and 0 for containment of
``end_port``. The tag becomes free, with its generation advanced, once the
event is taken.

The tracker commits one lookup or one end per cycle and reports results and
end events in commit order, so ``result_valid`` and ``end_valid`` are never
high in the same cycle.

A request that times out may still wait in input 8. It is killed by the
departure check when it leaves, and the tracker does not offer its index
again before then.

Reset
-----

The bridge follows ``rst_n`` alone. Reset loses every burst in progress on
both AXI interfaces, every read slot of both buffers, the contents of both
buffers and the credits of input 8, which restart at their full values.
RREADY of the manager stays low until the DMA read-data buffer has been
initialized. While ``rst_n`` is
low every ready and every valid of the bridge is low, and they stay low in
the first cycle after it. The subordinate's address and write data channels
then stay closed until ``enable`` is asserted, and the read address channel
also until the read buffer has been initialized. A request accepted in the
first cycle the channels open is carried out normally. Completions of
requests sent before the reset find no tag and are dropped as unexpected.

Error events
------------

.. list-table::
   :header-rows: 1

   * - Event
     - Cause
     - Header logged
   * - ``ERR_UNEXPECTED_CPL``
     - A completion at output 8 that matches no tag. The block logs it
       against the root port named on ``err_port``, not against port 8
     - The completion's
   * - ``ERR_POISONED``
     - A completion of a CPU read with EP set
     - The completion's
   * - ``ERR_COMPLETER_ABORT``
     - SLVERR on a manager read (CA sent), raised on ``dma_err``. The block
       logs it against the requester's root port named on ``dma_err_port``
     - The CA completion's
   * - ``ERR_CORR_INTERNAL``, ``ERR_UNCORR_INTERNAL``
     - Single-bit or double-bit error on a functional read of the read buffer
       or of the DMA read-data buffer
     - None

DECERR on a manager read sends a UR completion and raises no error event. A
B response other than OKAY is counted in HOST_WRITE_ERRORS and raises no error
event, because the block takes no error of port 8 from ``err``. Two errors of
one kind that meet in a cycle on ``err`` give pulses in successive cycles. The
two buffers also report their scrub results and functional errors
on ``scrub`` and ``dma_scrub``. The bridge raises no containment done bit,
because the VOQ, the reassembly and the tracker carry out the flush.

Verification
------------

The bridge has its own testbench, ``dv/host`` (``make test-host``). It drives
the subordinate from a CPU model, serves the manager from an AXI memory model
with programmable stalls and error pages, and stands in for the tracker, for
input 8 with the endpoints behind the root ports, for output 8 and for
``wk_cfg``. Expected values come from models written from this document,
namely the write splitting rule, the byte contents of endpoint and host
memory, the tag protocol and the completion rules. The bound checker
``wk_host_bridge_chk`` checks AXI handshake stability, responses only for
open bursts of their ID, quiet handshakes in reset, the two-cycle rule of
input 8 and the tag protocol.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``wr_split``
     - Every memory write against the splitting rule, byte by byte, for
       random bursts with full, contiguous, random and dword-gap strobes to
       3 DW and 4 DW windows and across 512-byte boundaries
   * - ``wr_blocked``
     - Bursts of every type, size and strobe style to two blocked ports among
       writes that go through. Every report names its port and
       DISCARD_POSTED, and the count at each port equals the writes that the
       splitting model gives. Then port 3 is blocked for 1,500 cycles under a
       stream of short bursts with input 8 slowed, and every write reaches
       input 8 or is counted, never both, with some of each and some writes
       reaching input 8 while the port is blocked
   * - ``b_timing``
     - Write responses never ahead of their memory writes, with input 8
       stalled and its posted data credits used up, and configuration and
       register writes answered after their completion
   * - ``rd_order``
     - Data, order per ID and RLAST of 200 reads over 8 IDs, with
       completions reordered across requests
   * - ``rd_buffer``
     - Twelve 4 KB reads of one ID among other reads, with scrubbing. The
       buffer fills (at least 384 words in use) and every beat is right. In
       every test, the reads accepted on AR behind an open read of their ID
       never hold more than 512 words at (ARLEN + 1) x 16 bytes each
   * - ``rd_many``
     - 64 reads of 4 KB with different IDs sent before any completion returns,
       without the read buffer
   * - ``rd_many_large``
     - The same with completions of 512 bytes that output 8 starts on
       ``host_ready`` as it was 10 cycles earlier
   * - ``fixed_wrap``
     - FIXED, WRAP and narrow reads and writes, byte beats that join into one
       write, and one read request per narrow INCR or WRAP burst
   * - ``decerr``
     - Unmapped accesses, a blocked port, configuration space no port
       forwards, register and bus 0 accesses, multi-beat register bursts
   * - ``cfg``
     - Configuration writes and reads of Type 0 and Type 1, UR, CA and
       poisoned completions
   * - ``timeout``
     - Reads and configuration requests that are never answered, late
       completions after the tag ended, and a request dropped in the output
       register when its tag ends, counted once on ``discard_pulse[8]``
   * - ``in_write``
     - AWID, burst shape, data and strobes of DMA writes from eight inputs
       with stalls, and reads and CPU completions held until the earlier
       writes have their B
   * - ``in_read``
     - DMA reads up to 4 KB with random alignment, MPS and RCB per port,
       RO and IDO, while CPU traffic shares input 8. Every completion ends
       where the cutting rule puts it
   * - ``in_read_whole``
     - Reads of one MPS and of one MPS and a dword, at every dword offset of
       the RCB and past it, for each MPS and RCB. Each read that fits is
       answered with one completion and each longer read with two
   * - ``in_error``
     - SLVERR and DECERR pages, reads running from good memory into them
   * - ``in_ar_stall``
     - DMA writes and a CPU read complete while AR is held off with inbound
       reads waiting
   * - ``in_reorder``
     - DMA reads from every port, of random size and alignment, with reads
       running into SLVERR and DECERR pages, against a memory that returns
       bursts of different IDs in random order and interleaves their beats.
       Several reads are outstanding at once
   * - ``in_interleave``
     - Two 4 KB reads from each of the eight ports against a memory that
       answers 300 to 500 cycles after AR, reorders IDs and interleaves their
       beats. Reads of at least four inputs are on AR together, and then
       short reads of at least six. The DMA read-data buffer is scrubbed every
       256 cycles, and no scrub waits more than 16 cycles inputs
   * - ``in_stale_contain``
     - Port 3 closes for 600 cycles with two reads on AR (R held) and two
       writes waiting for B, and a read taken while it is closed. No
       completion is built from them, the count is exactly 51, reads of port
       6 carry on, and reads of port 3 that reuse the tags afterwards are
       answered with their own data
   * - ``in_stale_reset``
     - The same with a closure of 40 cycles and of 5 cycles, as a link that
       goes down and returns
   * - ``in_stale_random``
     - Random DMA reads and writes of all ports with twelve closures of a
       random port for 5 to 405 cycles, half of them in mid-traffic. No
       completion of a read taken before or during a closure reaches input 8
       unless port p is blocked there, and for the closures made after the
       bridge has settled the stale count equals the writes waiting for B,
       the R beats still owed and the reads still queued
   * - ``in_error_one``
     - Eight 1 KB reads outstanding together, one of which runs into an
       SLVERR page. Only that read ends, with one CA completion
   * - ``in_read_pass``
     - A read of input 2 issues and completes while an older read of input 1
       waits for the B of a write whose response is held. Then six waiting
       reads of input 1 and twelve reads of inputs 2 to 7 taken behind them,
       of which all twelve complete before the B is released
   * - ``in_stale_wrap``
     - A read of port 3 waits for a held B, behind a read of port 1 that also
       waits, through 16 closures of port 3. It is never sent, a read taken
       after the closures is answered, and the count is exactly 2
   * - ``in_stale_held``
     - Input 8 takes nothing while two completions of port 5 and one of port
       6 wait in the bridge and port 5 closes and reopens. Neither completion
       of port 5 enters input 8, the count is exactly 2, and the completion of
       port 6 arrives
   * - ``in_dma_pattern``
     - Writes, then reads, of eight sizes up to 512 bytes at a dword offset
       from every port, a 3,000-byte unaligned read, a one-byte and a
       zero-length read, with RCB 64 and then 128
   * - ``r_stall``
     - Eight 4 KB CPU reads, answered with completions of up to 512 bytes
       that output 8 starts on ``host_ready`` as it was 10 cycles earlier,
       with R stalled in the middle of their data, then 60 DMA writes, which
       must all get their B. Output 8 never waits more
       than 64 cycles inside a completion
   * - ``in_ar_lag``
     - 60 DMA writes complete while AR is held off with 60 reads waiting and
       output 8 decides on ``host_ready`` as it was 10 cycles earlier
   * - ``in_ar_many``
     - 24 reads of 64 bytes from each of the eight ports wait while AR is
       held off and 64 DMA writes complete, then all 192 are answered, with
       output 8 deciding on ``host_ready`` as it was 10 cycles earlier
   * - ``msi``
     - 40 MSI writes enter input 8 unchanged and in order while CPU requests
       and inbound read completions compete for it, and MSI writes released
       at output 8 from input 8 reach host memory with AWID 8
   * - ``reset``
     - Reset in mid-traffic, quiet handshakes in reset, accesses presented
       in the first cycle after reset, traffic afterwards
   * - ``init_ready``
     - No AXI ready or valid of either port until initialization ends after
       a reset in mid-traffic
   * - ``contain_late_tag``
     - Requests that take their tags after the tags step of their blocked
       port are dropped, reported on ``drop_valid`` and answered once
       within 512 cycles
   * - ``in_error_port``
     - CA completions of DMA reads from several ports reported on
       ``dma_err`` with the requester's port and header

The expected data of a CPU read is what the endpoint model served for it,
because a later CPU write can change endpoint memory before the R beat
arrives. Each served 16-byte block is kept, and a byte of an R beat must equal
that byte in a serve of its block made after the read was issued. Where reads
of several IDs to one block are in flight, any of their serves is accepted.

Every test passes with its fixed seed under ``make test-host``. The
``in_read``, ``in_reorder``, ``in_error``, ``in_ar_many``, ``in_interleave``,
``in_stale_contain``, ``in_stale_reset``, ``in_stale_random``,
``in_error_one``, ``in_read_pass``, ``in_stale_wrap``, ``in_stale_held``,
``rd_order``, ``rd_buffer``, ``rd_many``, ``fixed_wrap``, ``b_timing``,
``timeout``, ``r_stall``, ``msi``, ``wr_split``, ``wr_blocked`` and ``decerr``
tests also pass with seeds 2 to 8 on the current RTL. The other tests were last run with seeds 2 to 16 on the earlier
completion path, which had room for 16 beats. The bench has no upset
injection into either buffer, so the poisoned completion of a double-bit
error in the DMA read-data buffer is not tested.

``make synth SYNTH_TOP=wk_host_bridge`` with the read pool, the stale marks
and the AR room check gave 281,801 cells and 50,393 um2 with a worst setup
slack of +482.9 ps at 384 MHz (slow corner, before placement, no failing
path). That path runs from ``s_axi_arlen`` to ``s_axi_arready`` through the
room check, with a fifth of the period as delay at each port. The worst path
between flops has +709.0 ps, and the worst hold slack is +61.7 ps. Choosing
the oldest read in the same cycle as loading it failed by 312.1 ps, so the
choice is registered, and that path now has +880.3 ps.
