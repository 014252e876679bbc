Data link layer
===============

Each root port has its own data link layer, ``wk_dll``. It sits between the
framed packet stream of the physical layer model and the port's transaction
layer. The receive side checks the LCRC and sequence number of every TLP,
passes TLPs to ``wk_tl_ingress`` as a cut-through stream with the verdict on
the last beat, and decides which Acks and Naks are due. The transmit side
numbers the TLPs from ``wk_tl_egress``, appends the LCRC, keeps every
unacknowledged packet in the replay buffer and replays them on a Nak or a
replay timer expiry. Flow-control initialization and UpdateFC DLLPs for VC0
are handled in the same unit. The behaviour seen at the ports is specified in
the interface specification (Data link layer). This chapter describes the
transmit path and the replay rules that the Murphi models check.

Transmit path
-------------

A new TLP goes to the link and into the replay buffer at the same time. The
framer takes the TLP from the egress, puts the two sequence bytes in front of
it and the LCRC behind it, and hands each packet beat to the transmitter in
the cycle in which it pairs the beat into a word for the buffer. The buffer
therefore adds no latency to a first transmission, and the words it holds are
exactly the beats that were sent. The sequence number is used up when the
egress ends the TLP without ``nullify``, and the start word and length of the
packet are then entered in the descriptor ring.

Only a replay reads the buffer. The replay walk sends the unacknowledged
packets in sequence order. Words read from the buffer pass the two-cycle read
latency of ``wk_ecc_ram`` and a four-word output FIFO before they become link
beats.

A TLP that the egress withdraws with ``nullify`` has already started on the
link, so its last beat carries ``tx_nullify`` and the complement of its LCRC.
It uses up no sequence number and its words are left unused. When the egress
leaves a gap inside a new TLP while the link is ready for the next beat, the
packet is cut short with a nullified closing beat, because the link cannot
idle inside a packet. The framer still writes the whole TLP into the buffer
and numbers it, and the next replay sends it. In the block the egress never
leaves such a gap while the port is in DL_Active (see the egress chapter), so
only the unit bench reaches this path.

Latency
-------

The data link layer takes the following share of the idle-latency target of
the interface specification (Performance).

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Path
     - Measured from and to
     - Cycles
   * - Transmit
     - The egress handshake of the first beat of a new TLP, on an idle link
       with ``tx_ready`` high, to its first packet beat presented with
       ``tx_valid``
     - 2
   * - Receive
     - The last beat of a TLP packet on the receive stream to the last beat of
       the TLP toward the ingress, which carries the verdict
     - 2

Replay rules
------------

The interface specification gives the Ack/Nak protocol. The following rules
complete it where the pipeline had to choose, and both Murphi models check
them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Rule
   * - Validity of an Ack or Nak
     - Sequence number s is valid when ((NEXT_TRANSMIT_SEQ - 1) - s) mod 4096
       <= ((NEXT_TRANSMIT_SEQ - 1) - ACKD_SEQ) mod 4096. ACKD_SEQ is valid, so
       a repeated Ack does nothing and Nak(ACKD_SEQ) replays every
       unacknowledged TLP. Any other value raises ERR_DL_PROTOCOL and the DLLP
       is dropped
   * - Nak with nothing left unacknowledged
     - No replay is started and REPLAY_NUM is unchanged
   * - Replay request (Nak or replay timer)
     - REPLAY_NUM is incremented at once and the restart flag is set. At the
       next packet boundary of the read walk, the walk starts again from
       ACKD_SEQ + 1. Packets already read into the FIFO are still sent, and
       the receiver discards them as duplicates or Naks them once. A request
       during a replay does the same
   * - Ack during a replay
     - ACKD_SEQ and REPLAY_NUM are updated at once. At each packet boundary of
       the walk, a sequence number that is no longer unacknowledged is
       replaced by ACKD_SEQ + 1. The free pointer of the buffer stays where it
       was until the replay ends, because the walk may still read those words
   * - New TLP during a replay
     - No new TLP starts while a replay is active. A TLP already taken by the
       framer is sent first and numbered, and the replay that follows sends
       it again in its turn
   * - Replay read with a single-bit error
     - The word is corrected on the fly and the packet goes out unchanged,
       whether or not the scrubber is working on the same word
   * - Replay read with a double-bit error
     - The packet continues to its last beat, which carries ``tx_nullify``,
       and ERR_UNCORR_INTERNAL is raised. The walk and the FIFO are emptied
       and no further TLP is sent until the port leaves DL_Active. A stored
       sequence field that differs from the sequence number the walk expects
       is treated the same way
   * - Beats of a nullified replay
     - Bytes beyond ``tx_nbytes`` of the last beat are zero, whatever the
       uncorrected word holds there. The LCRC bytes sent after the error is
       seen are complemented. When the last beat holds two bytes and only the
       last word is in error, the first two LCRC bytes have already left
       unchanged, and the LCRC is wrong in its last two bytes only
   * - Counting a nullified replay
     - The TLP is counted once in DISCARD_UNCORRECTABLE in the cycle after its
       last beat, unless an Ack has freed it by then, because the partner then
       already holds it. A TLP counted this way is left out of the replay
       discards at the next link down
   * - Scrub write-back against a functional write
     - The scrub slot of ``wk_ecc_ram`` reads a word in a free port cycle and
       writes the corrected word back in a later free cycle. A link write to
       the same word in between cancels the write-back
   * - Gap of the egress inside a new TLP
     - The packet is cut short on the link with ``tx_nullify``. The TLP is
       still written whole and numbered, and the partner's Nak of the next
       TLP or the replay timer replays it
   * - Containment or link down
     - The port goes to DL_Inactive. The packet on the link is abandoned, the
       framer, the walk and the FIFO are emptied, and the unacknowledged TLPs
       are counted as replay discards in one report, taken from the sequence
       numbers before they are reset, so a replay in progress changes nothing
   * - Admission of a new TLP
     - A TLP starts only when the buffer has room for the largest packet (17
       words) plus one spare word, so the word ring is never completely full,
       and fewer than 2048 TLPs are unacknowledged
   * - Port priority of the replay buffer
     - A link write goes before a replay read, and the scrub slot takes only
       cycles with neither. A link write is never refused, because its beat
       is already on the link. Replay reads wait while the framer holds a TLP
       or a word, so no write takes a read slot during a replay and the FIFO
       cannot run dry inside a packet
   * - Read credit
     - A read is issued only while the FIFO entries plus the reads in flight
       are fewer than the FIFO depth

Protocol models
---------------

Two Murphi models in ``dv/murphi/`` are checked with rumur. ``make model``
builds both into ``build/murphi/`` (generated C compiled with ``-O2 -mcx16``),
runs them, and fails if rumur is missing, if a model reports an error, or if
any of its cover statements is never reached. Fields that carry no information
in a state (empty link slots, free replay entries, idle pipeline registers)
are undefined, so that states differing only there are merged.

``wk_acknak.m`` is the protocol between the transmitter and the receiver of
one link direction. It holds NEXT_TRANSMIT_SEQ, ACKD_SEQ, the replay buffer
contents, REPLAY_NUM and the replay state on the transmit side, NEXT_RCV_SEQ,
the Nak-scheduled flag and the pending Ack or Nak on the receive side, and a
TLP link and a DLLP link between them. The replay timer is an event that may
fire whenever a TLP is unacknowledged, also during a replay. A TLP may arrive
with a bad LCRC or be lost, and a DLLP may be lost or taken twice. A REPLAY_NUM
rollover empties both links, which is what a retrain does to the packets in
flight. An Ack or Nak that fails the validity test is an error of the model,
because the receiver only ever sends legal ones.

``wk_replay_pipe.m`` is the transmit path of ``wk_dll``, one rule firing per
clock cycle. Its tables are the replay buffer words with a SECDED state each
(good, single-bit error, double-bit error), the descriptor ring with the start
word and length of each unacknowledged sequence number, the free and
allocation pointers, the framer, which puts each word on the link and into
its word register in front of the RAM in the same cycle, with the flag of a
packet cut short, the count of packets fully written, the replay walk, the
two-cycle RAM read latency, the output FIFO, the packet on the link with its
source and nullify flag, the scrub slot of ``wk_ecc_ram`` with its cancel on
a functional write, and the containment and halt flags. The inputs of a cycle
are the link ready, an Ack or Nak, a new TLP of one or two words from the
egress, which the egress may nullify on any word, and a gap of the egress
inside its TLP. The link partner counts the packets it receives whole and in
order. It acknowledges all of them, and a Nak may name any of them, which
stands for the loss of the packets after it.

.. list-table:: Model sizes
   :header-rows: 1

   * - Quantity
     - Design
     - ``wk_acknak.m``
     - ``wk_replay_pipe.m``
   * - Sequence space
     - 4096
     - 8
     - 4
   * - Unacknowledged TLPs at most
     - 2048
     - 4
     - 2
   * - Replay buffer
     - 256 words
     - one entry per sequence number
     - 4 words
   * - Room needed to start a TLP
     - 18 words
     - none
     - 3 words
   * - Descriptor ring
     - 256 entries
     - none
     - 2 entries
   * - Packet size
     - 1 to 17 words
     - one TLP
     - 1 or 2 words
   * - Links
     - none
     - 2 TLPs and 2 DLLPs in flight
     - none
   * - Output FIFO
     - 4 words
     - none
     - 2 words
   * - TLPs per run
     - unbounded
     - 11
     - unbounded

Eleven TLPs with a sequence space of 8 let a replay cross the wrap from 7 to 0
with four TLPs outstanding. In the pipeline model, four words with a start
room of three make both admission limits reachable (a two-word packet blocks
the next one, two one-word packets reach the sequence limit), and the sequence
space of 4 wraps inside a replay.

The checks are these.

* In-order, exactly-once delivery: every TLP the receiver accepts carries the
  payload number it expects next (``wk_acknak.m``).
* Ownership: a replay buffer entry is freed only by an Ack for it and only
  after the receiver has accepted it, a new TLP never overwrites an entry still
  held, no read touches a freed word or a word not yet written, and the framer
  writes only inside its own packet (both models).
* Data: every replayed word is the word written, and first sent, under that
  sequence number, the words of a packet leave in order, new and replayed
  words never mix in one packet, and a packet with a double-bit error or a
  wrong sequence field ends with ``tx_nullify`` (``wk_replay_pipe.m``).
* Scrub: a scrub write-back never follows a functional write to its word
  (``wk_replay_pipe.m``).
* Legal DLLPs: a valid Ack, a repeated Ack or Nak(ACKD_SEQ) never trips the
  protocol error (both models).
* Deadlock: in ``wk_acknak.m`` some rule is enabled in every state, and from
  every state the system can reach completion, which is every TLP delivered
  and acknowledged with both links empty. ``wk_replay_pipe.m`` has an idle
  cycle enabled in every state, so a state from which no rule leads to another
  state is its deadlock. A contained or halted port leaves that state through
  link down, which clears the link state and keeps the upsets in the words.

Cover statements make sure each corner case is reached: replay across the
sequence wrap, Nak(ACKD_SEQ) with TLPs outstanding, a repeated Ack, Nak during
replay, an Ack that skips part of a replay, REPLAY_NUM rollover, a Nak while the
scrubber holds a corrected word that is being replayed, a cancelled scrub
write-back, single-bit and double-bit errors on a replay read, containment in
the middle of a packet, an egress nullify, a packet across the word wrap, a
new TLP sent ahead of a requested replay, and an egress gap that cuts a packet
short, followed by that TLP written whole.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

``wk_acknak.m`` abstracts timing. The Ack latency timer and the replay timer
are events that may fire at any time, and faults act on the packet at the head
of each link, which gives the same outcomes as a fault anywhere in the queue.
Flow control, nullified TLPs and link down are not in it.

``wk_replay_pipe.m`` moves one 32-byte word per link cycle instead of one
beat, so the LCRC insertion, the beat order inside a word and the DLLPs that
share the link are not in it. The framer's second stage is folded into the
link cycle, so a new TLP is admitted only in a cycle in which the link takes
its first word, and the two-cycle transmit latency is not in the model. Nor
is the underrun of the output FIFO inside a replayed packet, because the
model's link takes a word per cycle where the design's takes at most one per
two. The unit bench asserts that ``tx_valid`` never falls inside a packet. DLLP priority appears only as cycles in which
the link takes no word. The replay timer is reduced to the Nak input, which
drives the same request. The model allows one fault per run: a single-bit
upset followed by one scrub read-modify-write of any word, a double-bit upset,
or containment. Two faults in one run and scrubs of good words, which change
nothing, are left out to keep the run under five minutes. After containment
or a halt the model takes no more DLLPs until the link goes down. Progress is
not checked in the pipeline model. After the exploration, rumur's liveness
proof settled about 500 of its 600,000 states per second on two cores, so the
run would have taken over twenty minutes. A pipeline that keeps
moving without finishing, such as a replay that never gets past its first
packet, is left to the unit bench, whose tests fail when traffic does not
settle.

Results
~~~~~~~

The machine was an 8-core host shared with other builds, with a load average
near 17, and ``make model`` gives each model two threads.
``wk_replay_pipe.m`` took 143 s, and ``wk_acknak.m`` was not changed since its
figures below were taken.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``wk_acknak.m``
     - 805,699
     - 5,339,245
     - 32 s
     - No error, all covers hit, liveness proved
   * - ``wk_replay_pipe.m``
     - 615,781
     - 4,385,581
     - 143 s
     - No error, no deadlock, all covers hit

Each model was also run with one rule broken at a time to see that its checks
can fail. Every counterexample found this way is repeated by a directed test
of the unit bench (``dv/dll``) or by an assertion of its checker.

.. list-table:: Counterexamples and their tests
   :header-rows: 1
   :widths: 30 44 26

   * - Broken rule
     - Counterexample
     - Test
   * - ACKD_SEQ treated as invalid
     - TLP 0 arrives with a bad LCRC, the receiver sends Nak(ACKD_SEQ), and the
       transmitter flags it as a protocol error
     - ``nak_ackd_seq``
   * - Replay does not skip TLPs acknowledged during it (``wk_acknak.m``)
     - TLP 0 sent, timer replay starts, Ack 0 frees it, and the replay reads
       the freed entry
     - ``ack_mid_replay``
   * - Free pointer follows ACKD_SEQ during a replay
     - A one-word and a two-word TLP are sent, Nak(ACKD_SEQ) starts a replay,
       Ack 0 arrives during it, and the next read touches a freed word
     - ``ack_mid_replay``
   * - Walk keeps a sequence number already acknowledged
     - TLP 0 is sent as Nak(ACKD_SEQ) arrives, Ack 0 follows before the walk's
       next boundary, and the walk looks up the ring entry of TLP 0
     - ``ack_mid_replay``
   * - Walk loads a packet before its last word is written
     - TLP 0 of one word goes out in the cycle in which Nak(ACKD_SEQ) arrives,
       and the walk looks the packet up while its word is still in the write
       register
     - assertion ``a_no_read_while_framing``
   * - Rest of a packet cut short is not written
     - A two-word TLP is cut short after its first word and its second word
       never reaches the buffer, so nothing can replay it
     - ``egress_gaps``
   * - Scrub write-back forgets a link write made while it waits for a free
       slot
     - Single-bit upset, scrub read, the word is freed and rewritten by the
       framer, and the old word is written back over it
     - ``scrub_race``
   * - Double-bit error not nullified
     - Double-bit upset in an unacknowledged word, Nak, and the word goes out
       in a packet with a good LCRC
     - ``replay_dbe``
   * - Read credit counts only the FIFO
     - Link not ready during a replay, so three reads are outstanding for a
       FIFO of two
     - ``replay_backpressure``
   * - Restart flag never cleared
     - The walk returns to the oldest packet at every boundary, so the replay
       never ends and no new TLP can start
     - ``nak_mid_replay``
   * - 7 of 8 sequence numbers outstanding (``wk_acknak.m``)
     - The receiver's NEXT_RCV_SEQ leaves the window from ACKD_SEQ + 1 to
       NEXT_TRANSMIT_SEQ. With 5 or 6 outstanding the model still passed, so
       the limit of half the space is kept as the specification gives it
     - none, the replay buffer holds at most 239 packets

Some broken rules gave no counterexample. In ``wk_acknak.m``, ignoring a Nak or
a timer expiry during a replay passed, because the timer always recovers, and
the restart is kept for latency. In ``wk_replay_pipe.m``, admitting new TLPs
during a replay passed (849,233 states), because a new TLP at a packet
boundary goes ahead of the replayed ones and the partner only sees it out of
order. The rule is kept because the interface specification makes new TLPs
wait. Replay reads issued while the framer holds a TLP were not run to the
end, because the model does not check an underrun of the output FIFO. The
unit bench found that fault as ``tx_valid`` falling inside a replayed packet
in ``egress_gaps``.

Two counterexamples met while the pipeline model was written came from its own
bookkeeping and were fixed in the model. A scrub write-back into a word that
was freed, but not rewritten, in the meantime is harmless. Words that a
nullified TLP leaves in free words are garbage, not held data.
