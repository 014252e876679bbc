Primitives
==========

The units share a small set of primitives in ``rtl/prim``. They are listed in
``rtl/prim.f``. The simulation models of the SRAM macros are listed separately
in ``rtl/prim_sim_macros.f`` and are never synthesized. Every clocked primitive
has the clock ``clk``, and all but the RAM have the synchronous active-low
reset ``rst_n``. The port tables omit both.

One-port RAM
------------

``wk_ram_1rw`` is the only way a unit holds an array. It has no reset, and
its content after power-up is undefined.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Port
     - Width
     - Dir
     - Function
   * - ``en``
     - 1
     - in
     - Access in this cycle
   * - ``we``
     - 1
     - in
     - Write when ``en`` is asserted, read otherwise
   * - ``addr``
     - log2(WORDS)
     - in
     - Word address, below WORDS
   * - ``wdata``
     - WIDTH
     - in
     - Write data
   * - ``rdata``
     - WIDTH
     - out
     - Data of the last read, valid the cycle after it and held until the next
       read

An array of at most 4,096 bits is a flop array inside the wrapper. A larger
array is tiled with ASAP7 fakeram macros. The macros have one port and no
write mask. Their output is undefined after a write or an idle cycle, so the
wrapper registers every read word and selects the register whenever the last
cycle was not a read. This adds one 2:1 multiplexer after the macro output. A
user that samples ``rdata`` only in the cycle after a read sets the parameter
HOLD_RDATA to 0 and saves the register. ``wk_ecc_ram`` does so.

The tiling is chosen at elaboration by ``ram_tiling`` in ``wk_prim_pkg`` from
the macros below. The footprint includes the 2 um placement halo on every
side.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - Macro
     - Words
     - Bits
     - Footprint (um²)
   * - ``fakeram7_256x256``
     - 256
     - 256
     - 3,278
   * - ``fakeram7_256x32``
     - 256
     - 32
     - 569
   * - ``fakeram7_128x64``
     - 128
     - 64
     - 530

Each candidate is either one macro kind, with the last column padded, or one
macro kind for the whole columns it fills plus a second, narrower kind for the
remaining bits. Rows are stacked to reach the word count, and the upper
address bits select the row. The candidate with the smallest total footprint
is taken, and the first one in table order wins a tie. The memories of the
block are tiled as follows.

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - Memory
     - Words x bits
     - Macros
   * - Replay buffer
     - 256 x 288
     - One 256x256 and one 256x32
   * - VOQ cell store bank
     - 512 x 288
     - Two rows of one 256x256 and one 256x32
   * - Host read buffer, DMA read-data buffer
     - 512 x 288
     - Two rows of one 256x256 and one 256x32
   * - Reassembly pool bank
     - 128 x 288
     - Five 128x64, the last one half used
   * - Queue memory of 5 to 26 data bits
     - 512 x 10 to 512 x 32
     - Two rows of one 256x32
   * - Queue memory of 64 data bits
     - 512 x 72
     - Four rows of one 128x64, and two rows of one 256x32 for the last 8 bits

A new macro needs a row in the table of ``wk_prim_pkg``, a branch in
``wk_ram_macro`` and a simulation model in ``dv/macro``. The models have the
module and port names of the LEF and Liberty views. They invert their output
in every cycle without a read, so a wrapper that relied on the output holding
fails in simulation.

Tests reach the stored bits through ``wk_ram_1rw_upset``, a testbench module
that the testbench binds into every ``wk_ram_1rw``. Its task ``flip(word,
bit)`` inverts one bit of the logical word in whichever flop or macro holds
it. The product has no error injection of its own.

SECDED code
-----------

``wk_secded_enc`` and ``wk_secded_dec`` are combinational. They implement a
Hsiao-style code of odd-weight columns. For DATA_W data bits the code has the
smallest number of check bits r for which 2^(r-1) - r is at least DATA_W, so
64 data bits take 8 check bits. The codeword is ``{check, data}``.

The column of data bit k is the k-th vector of r bits, counting vectors of
weight 3 in increasing value first, then those of weight 5, then 7. Check bit
j is the XOR of the data bits whose column has bit j set. For the 64-bit lane
this gives the equations below.

.. list-table::
   :header-rows: 1
   :widths: 10 62 28

   * - Check
     - Data bits
     - Mask
   * - 0
     - 0-2, 4-5, 7, 10-11, 13, 16, 20-21, 23, 26, 30, 35-36, 38, 41, 45, 50,
       56-60, 62-63
     - DF04_2258_44B1_2CB7
   * - 1
     - 0-1, 3-4, 6, 8, 10, 12, 14, 17, 20, 22, 24, 27, 31, 35, 37, 39, 42, 46,
       51, 56-59, 61-63
     - EF08_44A8_8952_555B
   * - 2
     - 0, 2-3, 5-6, 9, 11-12, 15, 18, 21-22, 25, 28, 32, 36-37, 40, 43, 47,
       52, 56-58, 60-63
     - F710_8931_1264_9A6D
   * - 3
     - 1-3, 7-9, 13-15, 19, 23-25, 29, 33, 38-40, 44, 48, 53, 56-57, 59-62
     - 7B21_11C2_2388_E38E
   * - 4
     - 4-9, 16-19, 26-29, 34, 41-44, 49, 54, 56, 58-61, 63
     - BD42_1E04_3C0F_03F0
   * - 5
     - 10-19, 30-34, 45-49, 55, 57-61
     - 3E83_E007_C00F_FC00
   * - 6
     - 20-34, 50-55, 62-63
     - C0FC_0007_FFF0_0000
   * - 7
     - 35-55
     - 00FF_FFF8_0000_0000

The decoder recomputes the check bits and XORs them with the stored ones to
form the syndrome. A zero syndrome is a clean word. A syndrome equal to a data
column flips that data bit, and a syndrome of weight one names a check bit.
Both assert ``sbe``. Any other nonzero syndrome asserts ``dbe`` and leaves the
data as read. Every double-bit error gives an even nonzero syndrome, so it is
always flagged and never miscorrected. Three or more flipped bits are outside
the code's guarantee.

SECDED RAM
----------

``wk_ecc_ram`` stores DATA_W bits as lanes of 64 data bits, each with its own
check bits, over one ``wk_ram_1rw``. A last lane of fewer than 64 bits gets the
check bits of its own width, so 256 data bits are stored as 288 bits and 18
data bits as 24. Lane k occupies stored bits 72k and up.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Port
     - Width
     - Dir
     - Function
   * - ``req``
     - 1
     - in
     - Functional access in this cycle
   * - ``we``
     - 1
     - in
     - Write when ``req`` is asserted, read otherwise
   * - ``addr``
     - log2(WORDS)
     - in
     - Word address
   * - ``wdata``
     - DATA_W
     - in
     - Write data
   * - ``rvalid``
     - 1
     - out
     - Read data valid, exactly two cycles after the read (READ_LATENCY)
   * - ``rdata``
     - DATA_W
     - out
     - Read data with single-bit errors corrected, held until the next read
   * - ``rd_sbe``
     - 1
     - out
     - With ``rvalid``, some lane of the word had a single-bit error
   * - ``rd_dbe``
     - 1
     - out
     - With ``rvalid``, some lane of the word had an uncorrectable error
   * - ``rd_addr``
     - ADDR_W
     - out
     - With ``rvalid``, the address of the word read
   * - ``scrub_req``
     - 1
     - in
     - Level, the scrubber wants the next word scrubbed
   * - ``scrub_ack``
     - 1
     - out
     - One-cycle pulse, one word done
   * - ``scrub_addr``
     - log2(WORDS)
     - out
     - With ``scrub_ack``, the word scrubbed
   * - ``scrub_sbe``
     - 1
     - out
     - With ``scrub_ack``, the word had a correctable error
   * - ``scrub_dbe``
     - 1
     - out
     - With ``scrub_ack``, the word had an uncorrectable lane that was not
       reported before, and was not written
   * - ``init_done``
     - 1
     - out
     - Every word has been written since the last reset

A functional read issued in cycle t is read from the array at the end of t,
decoded in t+1 and presented with ``rvalid`` in t+2. The functional port never
waits. A functional read returns the corrected data but does not repair the
array.

The RAM keeps its own scrub pointer. It starts at word 0 after reset and
advances by one word per scrub, from WORDS-1 back to 0. A scrub proceeds as
follows.

#. The scrub read of the pointed word takes the first cycle t in which
   ``scrub_req`` is asserted, ``req`` is low and no scrub is in progress.
#. The word is decoded in t+1.
#. From t+2 the result is acted on. A clean word, or a word with an
   uncorrectable lane, is done at once. A word with correctable errors only is
   re-encoded and written back in the first cycle from t+2 on in which
   ``req`` is low, and is done in that cycle.
#. ``scrub_ack`` is asserted in the cycle after the word is done, and the next
   scrub read can take that same cycle.

A word therefore takes at least three cycles and two free slots when it needs
a write-back. A scrub that has started completes even if ``scrub_req`` drops.

The write-back is a read-modify-write that no functional write can overtake.
If a functional write to the scrubbed word happens in any cycle from t+1 up to
the cycle that would carry the write-back, the write-back is cancelled,
because the functional write has already stored good data. The word is then
done in the cycle of the write, or in t+2 for a write in t+1, and
``scrub_sbe`` is still reported, since the upset was found. A functional read
of the word in the same window returns corrected data and does not change the
outcome.

A word with an uncorrectable lane is never written back, even when other lanes
hold correctable errors. Re-encoding it would store the bad lane with valid
check bits and hide the error.

Such a word keeps its error until its owner writes it again, and the scrub
pointer comes back to it on every pass. The RAM therefore keeps a table of
REPORTED_WORDS = 4 entries, each with the address of a word and the lanes that
its last scrub found uncorrectable, and ``scrub_dbe`` is asserted only when a
scrub finds an uncorrectable lane that is not kept for that word. The table is
updated in the cycle that the word is done, as follows.

* A word found with uncorrectable lanes is kept with exactly those lanes, if
  it has an entry already or an entry is free.
* A kept word found without an uncorrectable lane loses its entry. This is
  also the case after a write-back.
* A functional write to a kept word frees its entry. A write in the cycle
  that a scrubbed word is done is applied after the update.
* A scrub overtaken by a functional write to its word leaves the table as the
  write left it. It is reported against the lanes that were kept when the
  word was read.
* Reset frees every entry.

A scrub with no report still asserts ``scrub_ack``. While all four entries are
taken, a further word found with an uncorrectable lane is reported on every
scrub of it, until a write to a kept word frees an entry. A functional read of
a kept word asserts ``rd_dbe`` every time, because its data is still wrong.
With L lanes, the table and the scrub state that it needs take
4 x (log2(WORDS) + L) + 2L + 3 flops, which is 63 for a 512 x 256 RAM.

Reset clears the read pipeline, the scrub state and the pointer, and no access
offered while ``rst_n`` is low reaches the array. The array keeps its content
through reset, and after power-up that content is random, so a word never
written could report either error on a scrub or functional read.

Initialization therefore follows every reset. In the WORDS cycles after
``rst_n`` rises, the RAM writes zero data with valid check bits to words 0 to
WORDS-1, one word per cycle, and then asserts ``init_done``, which stays
asserted until the next reset. The largest memory of the block has 512 words,
so initialization ends well within INIT_CYCLES. While ``init_done`` is low,
scrub requests wait, and the owning unit must not assert ``req``, because a
functional access in that time is ignored. Every owning unit reports its
``init_done`` on its scrub interface, and the top level holds the links down
and the AXI subordinate stalled until every memory of the block is
initialized (see the interface specification, Clocking, reset and
initialization).

Triplicated register
--------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Port
     - Width
     - Dir
     - Function
   * - ``we``
     - 1
     - in
     - Load ``d`` into every copy
   * - ``d``
     - WIDTH
     - in
     - New value
   * - ``q``
     - WIDTH
     - out
     - Bitwise majority of the copies
   * - ``disagree``
     - 1
     - out
     - The copies differ in this cycle

``wk_tmr_reg`` keeps three copies of a WIDTH-bit register. The output ``q`` is
the bitwise majority of the copies. When ``we`` is asserted every copy loads
``d``. Otherwise every copy loads ``q``, so a copy hit by an upset is
outvoted in the same cycle and corrected at the next edge. ``disagree`` is
combinational and is asserted in every cycle in which the copies differ, which
for a single upset is the one cycle between the upset and the next edge.
Reset loads RESET_VALUE into all three copies.

Each copy is written by its own process carrying a ``keep`` attribute. Without
it synthesis merges the three flops, because their inputs are identical. A
``keep`` on the variables alone does not prevent the merge.

LFSR
----

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Port
     - Width
     - Dir
     - Function
   * - ``en``
     - 1
     - in
     - Advance one step
   * - ``state``
     - WIDTH
     - out
     - Register contents

``wk_lfsr`` is a Fibonacci LFSR of WIDTH bits, from 8 to 32, shifting left
when ``en`` is asserted. The feedback is the XOR of the state bits selected by
a maximal-length tap table (Xilinx application note XAPP052), so the
period is 2^WIDTH - 1 from any nonzero state. Reset loads SEED, which must not
be zero. If the state is ever zero, which only an upset can cause, the next
edge loads SEED whether or not ``en`` is asserted.

LCRC and DLLP CRC
-----------------

Both CRCs follow the PCI Express Base Specification, section 3.6.2.1 for the
LCRC and section 3.5.2.1 for the DLLP CRC. Bit 0 of each byte enters first,
the remainder is complemented, and its most significant bit is transmitted
first. In the reflected form used here this means that the ``crc`` output is
the complemented register, with ``crc[7:0]`` the first byte on the link. The
LCRC equals the value of zlib's ``crc32`` over the same bytes. Run over a
packet followed by its own LCRC, ``crc`` reads 2144_DF1Ch.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Port
     - Width
     - Dir
     - Function
   * - ``start``
     - 1
     - in
     - With ``valid``, first beat of a packet, restart from the seed
   * - ``valid``
     - 1
     - in
     - A beat is present
   * - ``data``
     - 128
     - in
     - Beat, byte k in bits 8k+7 to 8k
   * - ``nbytes``
     - 5
     - in
     - Valid bytes from byte 0 up, 1 to 16
   * - ``crc``
     - 32
     - out
     - LCRC of the bytes since the last ``start``, ``crc[7:0]`` sent first
   * - ``crc_valid``
     - 1
     - out
     - The cycle after each beat

``wk_lcrc_beat`` takes one 128-bit beat per cycle. Byte k of the beat is bits
8k+7 to 8k, and ``nbytes`` gives the valid bytes from byte 0 up, from 1 to 16.
``start`` marks the first beat of a packet and restarts from the seed
FFFF_FFFFh. ``crc_valid`` is asserted in the cycle after every beat, and
``crc`` then covers every byte from the last ``start`` up to and including that
beat, so the value after the last beat is the LCRC to append. For a link packet
the covered bytes are the two sequence number bytes and the TLP.

The beat is handled in one cycle. The running remainder is XORed into the
first four bytes of the beat, which lets a single constant 128-bit XOR matrix
that starts from a zero remainder process the beat. A short beat is shifted
so that its bytes end at byte 15, because leading zero bytes leave a
zero-start CRC unchanged. For a beat of one to three bytes the remainder bytes
the beat does not reach are shifted down and XORed into the result. The path
is the byte shifter (four 2:1 levels) followed by XOR trees of up to 69 inputs,
well inside one cycle at 384 MHz.

``wk_crc16_dllp`` is combinational. It takes the four DLLP bytes with byte 0
in ``data[7:0]`` and returns the CRC-16 with polynomial 100Bh and seed FFFFh,
with ``crc[7:0]`` being byte 4 of the DLLP packet.

FIFO
----

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Port
     - Width
     - Dir
     - Function
   * - ``in_valid``
     - 1
     - in
     - Entry offered
   * - ``in_ready``
     - 1
     - out
     - Entry taken when ``in_valid`` is also asserted
   * - ``in_data``
     - WIDTH
     - in
     - Entry
   * - ``out_valid``
     - 1
     - out
     - Oldest entry present
   * - ``out_ready``
     - 1
     - in
     - Oldest entry taken when ``out_valid`` is also asserted
   * - ``out_data``
     - WIDTH
     - out
     - Oldest entry
   * - ``count``
     - log2(DEPTH+1)
     - out
     - Entries held

``wk_fifo`` holds up to DEPTH entries, for any DEPTH of 2 or more. The oldest
entry sits in the output register, so ``out_valid`` and ``out_data`` are
flops, and the other DEPTH-1 entries form a ring. An entry written into an
empty FIFO is presented in the next cycle. ``count`` is the number of entries
held. ``in_ready`` is asserted while ``count`` is below DEPTH and ``rst_n`` is
high, and it does not depend on ``out_ready`` in the same cycle. A full FIFO
therefore takes no entry in a cycle in which it is also read. ``out_valid``
and ``out_data`` hold while ``out_ready`` is low. Nothing is required of the
producer while it is stalled.

Verification
------------

The ``prim`` testbench builds every primitive once and selects a test with
``+test=NAME``. The expected values come from models in the testbench, never
from the design: an array model for the RAMs, a column enumeration of its own
and the table above for SECDED, a cycle model of the scrub slot that applies
the rules of this chapter, a queue model for the FIFO, and bit-serial CRCs in
the form of the base specification. Bound checkers in ``dv/chk`` carry the
concurrent assertions (FIFO overflow and underflow, output stability, read
latency, scrub ordering, the write-back rule, the reports of kept words, voting
and resynchronization, LFSR reseed).

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Test
     - Configurations and checks
     - Result
   * - ``ram_1rw``
     - 24x72 (flops), 256x288, 512x288, 128x288, 512x24 and 300x40 under
       random reads and writes, data held through writes and idle cycles, and
       the tiling of the memory table above
     - Passes
   * - ``secded``
     - Data widths 8, 16, 18, 26, 57 and 64. Every single-bit error with its
       syndrome, every double-bit error for four words, 20,000 random
       double-bit errors, and the 64-bit equations against the table above
     - Passes
   * - ``ecc_ram_traffic``
     - 512x256, 128x256 and 12x80 under random traffic with scrubbing
     - Passes
   * - ``ecc_ram_errors``
     - Errors forced in data and check bits, in one or two lanes, with two
       reads of each word
     - Passes
   * - ``ecc_ram_scrub``
     - Two scrub passes over words with a forced single-bit error, a
       double-bit error, or a single-bit error beside a double-bit error in
       another lane, with reads of other words interleaved. The second pass
       reports only the words that found the table full
     - Passes
   * - ``ecc_ram_race``
     - Functional writes and reads of the scrubbed word at each cycle of the
       read-modify-write, and a write-back held by busy slots
     - Passes
   * - ``ecc_ram_wrap``
     - Scrub order over two full passes
     - Passes
   * - ``ecc_ram_reset``
     - Reset during traffic and scrubbing with accesses offered in reset, then
       an access in the first cycle after it
     - Passes
   * - ``ecc_ram_dbe_once``
     - A double-bit error left in one word over three passes is reported once
       and flagged by every read. After a write and a new upset it is reported
       again, and so is a second bad lane. A write during the scrub of the
       kept word frees its entry
     - Passes
   * - ``ecc_ram_dbe_words``
     - Two words with a double-bit error over three passes, then six, of
       which the two found with the table full are reported on every pass,
       and a write that frees an entry for one of them
     - Passes
   * - ``tmr_reg``
     - An upset in every bit of every copy, upsets in a write cycle, two copies
       upset in different bits, reset during a disagreement
     - Passes
   * - ``lfsr``
     - Full period of widths 8 to 20, widths 21, 24, 28 and 32 against a model,
       enable low, reseed from zero
     - Passes
   * - ``lcrc``
     - Known packets, 1,500 random packets of 1 to 600 bytes with idle cycles
       between beats, the residue, a restart and a reset in mid-packet
     - Passes
   * - ``crc16_dllp``
     - Known DLLPs and 50,000 random DLLPs against the bit-serial reference
     - Passes
   * - ``fifo``
     - Depths 2, 3, 4, 5 and 7 with random back-pressure, full streaming, reset
       in mid-traffic and an offer in the first cycle after it
     - Passes

The known LCRC vectors are link packets whose TLP dwords follow the layout of
cocotbext-pcie's ``Tlp.pack_header``, with the LCRC from zlib's ``crc32``,
since cocotbext-pcie does not compute an LCRC. The known DLLP vectors use
cocotbext-pcie's ``Dllp.pack`` and ``Dllp.pack_crc``. ``dv/model/crc_vectors.py``
prints both sets.
