Data link layer microarchitecture
=================================

Each root port has one ``wk_dll``. It receives the framed packet stream of the
physical layer, checks and strips the sequence number and LCRC of every TLP
and passes the TLP cut-through to ``wk_tl_ingress``. It frames the TLPs of
``wk_tl_egress`` with a sequence number and LCRC and sends them as they
arrive, keeps a copy in the replay buffer until the link partner acknowledges
them, and replays them from there.
It also runs flow-control initialization and the link state. The protocol
rules are those of the Interface specification, section "Data link layer",
and of the chapter `Data link layer <dll.rst>`_. The unit is split into five
modules under one wrapper.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``wk_dll``
     - Wrapper, ACK_LIMIT and REPLAY_LIMIT table, link controls, error,
       upset and discard reports
   * - ``wk_dll_fc``
     - Link state machine, InitFC and UpdateFC scheduling, partner limits
   * - ``wk_dll_rx``
     - Receive LCRC and sequence checks, realignment of the TLP stream, Ack
       and Nak scheduling, DLLP decode, NEXT_RCV_SEQ
   * - ``wk_dll_frame``
     - Framing of new TLPs with their LCRC, toward the link and into replay
       buffer words
   * - ``wk_dll_replay``
     - Replay buffer, descriptor ring, NEXT_TRANSMIT_SEQ and ACKD_SEQ, Ack
       and Nak processing, replay timer, replay walk toward the link
   * - ``wk_dll_tx``
     - Transmit arbitration between Ack or Nak, flow-control DLLPs, new TLPs
       and replayed TLPs, and the closing beat of a packet cut short

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Port
     - Dir
     - Use
   * - ``link_*``, ``rx_*``, ``tx_*``
     - 
     - Link group of one root port, as at the top level
   * - ``fc_init2``
     - out
     - The port is in FC_INIT2, in which received TLPs already pass to the
       ingress
   * - ``rx_tlp`` (``wk_tlp_if.src``)
     - out
     - Cut-through TLP stream toward the ingress, ``good`` on the last beat.
       ``ready`` is ignored
   * - ``tx_tlp`` (``wk_tlp_if.dst``)
     - in
     - Whole TLPs from the egress with valid and ready. ``nullify`` on the
       last beat withdraws the TLP
   * - ``fc`` (``wk_fc_if.dll``)
     - 
     - Advertised credits in, partner limits and ``init_done`` out
   * - ``cfg`` (``wk_port_cfg_if.port``)
     - 
     - MPS, Link Disable, Retrain Link and Secondary Bus Reset in. Drives
       ``link_up``, ``dl_active``, ``rate``, ``width`` and ``training``
   * - ``contained``, ``flushing``
     - in
     - Voted contained state of the port, and the port reset flush of
       ``wk_contain`` that holds the link in DL_Inactive
   * - ``err`` (``wk_err_if.src``)
     - out
     - ERR_BAD_TLP, ERR_BAD_DLLP, ERR_REPLAY_ROLLOVER, ERR_REPLAY_TIMEOUT,
       ERR_CORR_INTERNAL, ERR_DL_PROTOCOL, ERR_SURPRISE_DOWN and
       ERR_UNCORR_INTERNAL, without header
   * - ``upset`` (``wk_upset_if.src``)
     - out
     - Disagreement of the three triplicated sequence numbers
   * - ``scrub`` (``wk_scrub_if.ram``)
     - 
     - Scrub slot of the replay buffer and its read error flags
   * - ``discard`` (``wk_discard_if.src``)
     - out
     - One DISCARD_UNCORR pulse for a replayed TLP nullified by a double-bit
       error
   * - ``replay_drop`` (``wk_replay_drop_if.src``)
     - out
     - The unacknowledged TLPs dropped at the entry to DL_Inactive, as one
       ``count`` with ``valid`` for one cycle

Receive path
------------

Every TLP beat feeds ``wk_lcrc_beat`` as it arrives, LCRC bytes included.
Run over a whole packet, the CRC reads 2144_DF1Ch when the LCRC is good and
FFFF_FFFFh when the partner sent the complement of the good LCRC, so the
verdict needs no byte alignment of the LCRC field. The sequence number is
taken from the first beat and compared with NEXT_RCV_SEQ when the last beat
is checked, one cycle after it arrived.

The TLP stream toward the ingress is shifted down by the two sequence bytes.
Output beat k is formed from packet beats k and k + 1, and it is registered in
the cycle that packet beat k + 1 arrives, so it leaves one cycle behind the
link. The last output beat waits one more cycle for the LCRC and carries the
verdict, two cycles after the last packet beat. When the last packet beat
carries more than six bytes, the output beat it completes leaves early as
usual, and the rest of that packet beat forms the last output beat. A packet
cut short by a new start flag or a DLLP ends with a closing beat that has
``good`` 0.

Acks are coalesced on a timer that starts when a TLP is accepted while no Ack
is pending. ``wk_dll_tx`` takes an Ack or Nak as soon as it is due and the
transmitter is between packets, and reads NEXT_RCV_SEQ - 1 in that cycle.

Transmit path
-------------

A new TLP is sent while it is written into the replay buffer.
``wk_dll_frame`` shifts the TLP up by the two sequence bytes and runs the
LCRC over the packet beats as they enter its second stage. The second stage
places the LCRC behind the last data byte, spilling into one more beat when
needed, and offers each beat to ``wk_dll_tx``. A beat moves only when the
transmitter takes it, and in that cycle it also enters the register that pairs
beats into 32-byte words for the buffer, so a ``tx_ready`` stall holds the
buffer write as well. The first packet beat is presented on ``tx_valid`` two
cycles after the egress hands over the first TLP beat. The sequence number is
used up, and the descriptor ring entry written, when the egress hands over the
last beat without ``nullify``.

A TLP withdrawn by the egress ends on the link with ``tx_nullify`` and the
complement of its LCRC. Its words stay behind unused and it does not count as
written. When the transmitter is inside a new packet and ready for the next
beat, but the framer has none, it sends a closing beat of 16 zero bytes with
``tx_eop`` and ``tx_nullify``. The framer then writes the rest of the TLP into
the buffer without offering it to the link, and the TLP is numbered as usual.

``wk_dll_tx`` chooses a packet at each packet boundary in this order: Ack or
Nak, flow-control DLLP, new TLP, replayed TLP. Inside a packet it takes beats
only from the source that started it.

Because a beat moves only when the transmitter takes it, ``tx_ready`` reaches
``tx_tlp.ready`` through the transmitter's choice and the framer's second
stage, about ten gate levels, in the same cycle. The egress registers its
output, so the path ends at the enables of that register.

Only replays read the buffer. A replay request sets the walk back to ACKD_SEQ
+ 1 at its next packet boundary, and the walk visits the sequence numbers in
order, reading the words of each packet into a four-word FIFO. At each packet
boundary it looks the next sequence number up in the descriptor ring. A
packet is read only after its last word has been written. An Ack that frees
the packet the walk would read next moves the walk to the oldest packet still
unacknowledged. Packets already in the FIFO are sent as they are, which the
partner treats as duplicates or out-of-order TLPs.

The replay buffer port gives initialization writes first, then link writes,
then replay reads. Replay reads are issued only against free FIFO entries and
only while the framer holds neither a TLP nor a word, so a replay packet never
waits for a write slot once it has started. The scrubber takes its slot in
cycles without a functional access.

.. list-table:: Replay buffer state
   :header-rows: 1
   :widths: 26 74

   * - State
     - Meaning
   * - ``alloc_ptr``
     - First word of the next new packet
   * - ``free_ptr``
     - First word of the oldest unacknowledged packet. It follows ACKD_SEQ
       only while no replay runs, so a word being replayed is never
       reallocated
   * - descriptor ring
     - 256 entries indexed by the low byte of the sequence number, each the
       start word (8 bits) and the packet bytes (10 bits), held in flops
   * - written count
     - Packets whose last word has been written, in sequence order

A new TLP starts only when at least 18 words are free, which is the largest
packet (538 bytes, 17 words) plus one, so the word pointers never meet when
the buffer is full. This limits the buffer to 238 words of unacknowledged
packets, at most 15 packets of the largest size or 238 of the smallest. The
limit of 2048 unacknowledged TLPs is checked as well, but the buffer is
always the tighter limit.

Errors on a replay read
-----------------------

A single-bit error is corrected by ``wk_ecc_ram`` and raises
ERR_CORR_INTERNAL. A double-bit error in any word of a packet, or a first
word whose stored sequence field differs from the one the walk expects, marks
the packet bad. Its remaining beats are sent and its last beat carries
``tx_nullify``. The output stage zeroes the bytes of the last beat beyond
``tx_nbytes`` and complements the LCRC bytes that follow the error, using the
packet length and a flag for the second-to-last word that travel with each
word through the read pipe and the FIFO. ERR_UNCORR_INTERNAL is raised, the
TLP is counted as DISCARD_UNCORR when it is still unacknowledged, the read
walk and the FIFO are flushed, and the transmitter halts. While halted no TLP is sent and received
Acks and Naks are ignored, until the link leaves DL_Active.

Link down
---------

On entry to DL_Inactive the sequence numbers, pointers, walk and FIFO are
reset. In the first cycle of DL_Inactive the sequence numbers still hold their
old values, and NEXT_TRANSMIT_SEQ - 1 - ACKD_SEQ, less a nullified replay
already counted as uncorrectable, is registered as the drop count. It is
reported on ``replay_drop`` in the second cycle of DL_Inactive, which is the
second cycle after ``link_up`` is first low or the port is first contained, in
hot reset or under Link Disable. No report is made when the count is 0.
``wk_contain`` adds the whole count to DISCARD_REPLAY in one step, so a replay
in progress or a full buffer of 239 TLPs takes no longer to count than one
TLP. A TLP half framed at that moment was never given a sequence number and is
not counted. Stray beats of it that the egress still presents are taken and
dropped.

Link state
----------

``wk_dll_fc`` leaves DL_Inactive when ``link_up`` is high, the replay buffer
has been initialized and no port reset flush is due. It returns to
DL_Inactive as soon as ``link_up`` falls or the port is contained, in hot
reset or has Link Disable set, and the packet in transmission is then
abandoned. An InitFC2 received while still in FC_INIT1 also ends FC_INIT2,
because a partner that sent it has already seen all our InitFC1 DLLPs, may
move to DL_Active on our first InitFC2, and need not send another. Without
this rule the link waits in FC_INIT2 until the partner's first TLP or
UpdateFC.

``link_disable`` is reset high, and a down counter in ``wk_dll`` keeps it high
for LINK_RESET_CYCLES after reset, which also holds the port in DL_Inactive.
Nothing else of a block reset reaches the link partner. A partner left in
DL_Active ignores InitFC DLLPs, and FC_INIT1 has no time-out, so without the
hold the port would wait there until software disabled the link.

Limits
------

ACK_LIMIT is taken from a table computed at elaboration for every rate,
width and MPS, and registered, so a retrain or an MPS change applies one
cycle later. REPLAY_LIMIT is three times ACK_LIMIT plus 128.

Replay buffer initialization
----------------------------

After reset every one of the 256 words is written with zero data, one word
per cycle, before the link may leave DL_Inactive. This takes 256 cycles, well
within INIT_CYCLES, and gives every word a valid codeword before the
scrubber's first request.

Verification
------------

The unit bench ``dv/dll`` joins ``wk_dll`` to the link partner models of the
top-level bench (``wk_lp_phy`` and ``wk_lp_dll`` of root port 3), whose fault
knobs it sets directly. The bench plays the egress and the
ingress, compares every TLP in both directions with what was sent, checks
that every replayed packet is bit for bit its first whole transmission, checks
the LCRC and CRC of everything the block sends against the bit-serial
CRCs of ``wk_tb_pkg``, which the partner bench checks against the
specification's examples, checks that no whole nullified packet carries a
good LCRC, and can inject Ack and Nak DLLPs between the partner's packets. It
also applies the receive rules of the interface specification to the stream
presented to the block, which gives the Naks and ERR_BAD_TLP events to expect.
``dv/chk/wk_dll_chk.sv`` holds the assertions on the transmit handshake, the
packet structure of both streams, the buffer and unacknowledged limits, the
replay rules and the drop report, which must come exactly once per entry to
DL_Inactive, in its second cycle, with the whole count.

.. list-table:: Tests of the unit bench (``make test-dll``)
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``traffic``
     - 300 TLPs each way arrive once, in order and unchanged, with Acks and
       UpdateFCs sent, no replay and no error
   * - ``tx_latency``, ``rx_latency``
     - 24 TLPs of 4 to 128 bytes of payload on an idle Gen3 x4 link each
       reach ``tx_valid`` within the 2 transmit cycles, and their verdict
       within the 2 receive cycles, of the latency table (`Data link layer
       <dll.rst>`_, Latency)
   * - ``tx_stream``
     - 3,000 TLPs of 16 bytes each way, with the egress presenting them back
       to back, keep the Gen3 x4 transmit link busy at least 95% of 5,000
       measured cycles, Acks and UpdateFCs included, with no replay
   * - ``rx_short_stream``
     - 2,000 reads of 12 bytes from the partner, back to back at Gen3 x4,
       must cross the receive stream within the link time of their packets
       and of the partner's DLLPs (20 and 8 bytes each at 10.256 bytes per
       cycle), and all must reach the ingress once and in order, with the
       Naks and ERR_BAD_TLP events that the receive rules give. It fails.
       Every packet starts a beat, so a 12-byte TLP takes two cycles and a
       DLLP one, and the first 2,000 TLP packets and 192 UpdateFCs on the
       stream took 4,192 cycles against 4,050 of link time. The physical
       layer holds the difference and passes its bound five times. It loses
       4 TLPs there, the block discards the TLPs that arrive ahead of them,
       and the partner's 46 replays deliver every read
   * - ``rx_hold_catch_up``
     - 64 UpdateFC-P DLLPs, each raising the posted data limit by 4 credits,
       followed at once by 60 TLPs (a 12-byte read and writes of 1, 8, 35, 16
       and 3 DW in turn). The physical layer's hold must reach 120 bytes and
       stay within its bound, and the beats must follow in consecutive cycles
       until the stream, counted from its first DLLP, is less than a beat and
       its framing behind the link. Every TLP reaches the ingress once and in
       order, the 64 limits are taken in order, and no Nak, replay or error
       occurs
   * - ``rx_hold_overflow``
     - 150 UpdateFC-P DLLPs that repeat the granted limit, then 200 reads of
       12 bytes and 30 TLPs of the sizes above, take the hold past its bound.
       At least one TLP must be lost, the link must retrain once for each
       overflow and stay up, and the block's Naks and ERR_BAD_TLP events must
       equal those that the receive rules give for the stream presented. The
       partner replays, every TLP reaches the ingress once and in order,
       every UpdateFC presented is taken, and no replay discard or other
       error is reported. On seed 1 the hold passes its bound once, one TLP
       is lost, one Nak and 11 ERR_BAD_TLP events follow and the partner
       replays 12 TLPs
   * - ``fc_init``
     - Partner limits from InitFC, infinite completion data, our advertised
       values at the partner, InitFC resent, link status
   * - ``rx_bad_lcrc``, ``rx_duplicate``, ``rx_nullified``
     - Bad LCRCs give ERR_BAD_TLP and at most one Nak each. Duplicates and
       nullified TLPs are dropped without Nak or error
   * - ``egress_nullify``
     - Every TLP withdrawn by the egress reaches the link exactly once,
       nullified, and uses up no sequence number
   * - ``egress_gaps``
     - Gaps in 30% of the egress beats cut new packets short. Every TLP is
       delivered once and in order, and the partner sends no more Naks than
       packets were cut short
   * - ``nak_ackd_seq``, ``ack_repeat``, ``acknak_invalid``
     - Nak(ACKD_SEQ) replays from ACKD_SEQ + 1 without error, repeated Acks do
       nothing, an Ack beyond NEXT_TRANSMIT_SEQ - 1 and a Nak behind ACKD_SEQ
       raise ERR_DL_PROTOCOL and change nothing
   * - ``seq_wrap_replay``
     - 4120 TLPs with timer replays and a Nak across the wrap, each replay
       bit for bit
   * - ``nak_mid_replay``, ``ack_mid_replay``
     - Naks and Acks injected during replays, no protocol error, every TLP
       delivered once
   * - ``nak_storm``
     - Four quick Naks give one ``link_retrain`` pulse and one
       ERR_REPLAY_ROLLOVER, and the partner's Nak storm is harmless
   * - ``dllp_drop_dup``
     - Dropped, duplicated and damaged DLLPs from the partner. ERR_BAD_DLLP
       counts exactly the DLLPs received with a bad CRC
   * - ``replay_timeout``
     - Withheld Acks raise ERR_REPLAY_TIMEOUT and the partner sees replays
   * - ``replay_sbe``, ``replay_dbe``
     - A single-bit error in every word is corrected on replay
       (ERR_CORR_INTERNAL). A double-bit error nullifies exactly one TLP,
       counts it as DISCARD_UNCORR, raises ERR_UNCORR_INTERNAL and stops the
       transmitter, and link down then counts the other 7 unacknowledged TLPs
       as replay discards
   * - ``replay_dbe_tail``
     - As ``replay_dbe`` with the double-bit error in byte 31 of one-word
       packets, which is never sent. The closing beat has zeros beyond
       ``tx_nbytes`` and the complement of the LCRC
   * - ``replay_dbe_split_lcrc``
     - A double-bit error in two check bits, which leaves the data intact, in
       34-byte packets whose LCRC spans the end of the first word and the
       last word. The nullified replay carries exactly the complement of its
       LCRC
   * - ``nak_scrub_replay``, ``scrub_race``
     - Naks and new writes while the scrubber corrects words, no damaged
       TLP
   * - ``unacked_limit``, ``buffer_full``, ``buffer_full_wrap``
     - The partner acknowledges one TLP every 200 cycles, inside the replay
       timer, so the buffer fills at the Gen3 x4 link rate. New TLPs then
       wait for room while the link is idle, the unacknowledged packets never
       hold more than 256 words and, with the word pointers wrapped, reach
       more than 238
   * - ``dllp_priority``
     - Every accepted TLP is acknowledged within ACK_LIMIT plus one largest
       packet
   * - ``link_down_replay``, ``contain_mid_replay``
     - Link down or containment during a replay reports the unacknowledged
       TLPs in one count in the second cycle after the cause, exactly for the
       containment, whose partner withholds its Acks, and to within the two
       Acks that can be in flight for the link down. Surprise down is raised
       only for the link down, and the link restarts from sequence number 0
   * - ``link_down_none``, ``link_down_one``, ``link_down_many``
     - With the partner's Acks withheld, link down with 0, 1 and 239
       unacknowledged TLPs (a buffer full of one-word packets) gives no
       report, or exactly one report of the exact count in the second cycle
       after ``link_up`` falls. The testbench holds ``flushing`` for 70
       cycles, about the shortest sequence of ``wk_contain`` (its REASM step
       alone waits 64), checks the count at its end and sees no further
       report in the next 300 cycles
   * - ``replay_backpressure``, ``retrain_width``
     - Retraining during a replay and to another rate and width under traffic
   * - ``reset_mid``
     - Block reset in mid-traffic, and a TLP offered from the first cycle
       after it is not taken before DL_Active
   * - ``reset_partner_active``
     - Block reset of ``wk_dll`` alone, starting inside a transmitted TLP,
       while the partner models stay in DL_Active. ``link_disable`` is high
       in every reset cycle after the first and for exactly 8192 cycles after
       reset, ``tx_valid`` is low in reset, the partner's link goes down once
       with no surprise down error, and the link returns to DL_Active and
       carries traffic from sequence number 0
