Test plan
=========

Verification rests on three invariants, checked by the top-level reference
model in each test. Ordering holds for each ingress-egress pair. No TLP is
lost or duplicated, except those discarded by containment, and each discard is
counted. Each host request completes exactly once within its timeout plus one
sweep. The hardest units have their own benches, and the Ack/Nak protocol
is model-checked before its RTL is written.

Each bench is built once with Verilator and runs each test as
``+test=NAME`` on a fixed seed, from random initial state, with assertions on
and a cycle watchdog. A test ends with ``TEST PASSED`` or ``$fatal``. Expected
values come from a model written from the specification (`Interface
specification <interface.rst>`_, `Errors and containment <errors.rst>`_), not
from the design. ``make test-NAME`` runs one bench and ``make test`` runs them
all.

A failing test can be excused as a known miss, which ``make test`` reports as
a known failure without failing. It must have a line in the README known
issues and be listed in its bench's ``<bench>_KNOWN_MISS`` with every failure
line that its log shows. A failure line starts with ``ERROR`` or contains
``%Error``, ``%Fatal``, ``%Warning``, ``TEST FAILED`` or ``Assertion failed``,
and it is compared whole, figures included, without Verilator's time stamp
and source location and without the cycle at which the bench reported an
error. The test is excused only when the
log ends with its own ``TEST FAILED`` verdict, followed by nothing but
Verilator's ``$stop`` and abort, and its failure lines are exactly the listed
ones. The run fails on an unlisted line, a missing or changed one, a verdict
whose error count differs from the ``ERROR`` lines, a watchdog, a time-out or
a crash, and also when a listed test passes, because its listing is then out
of date.

The status column says whether a test exists, that is, whether it is listed in
its bench's ``bench.mk`` or make fragment. Where a bench runs a planned test
under another name, the status gives that name. Tests that a bench runs beyond
this plan follow the planned ones in each table. The status says nothing about
whether a test passes. The `Design review <design_review.rst>`_ gives the last
result of each test that covers one of its findings.

Benches
-------

.. list-table::
   :header-rows: 1
   :widths: 14 30 36 20

   * - Bench
     - Device under test
     - Reference
     - Status
   * - model
     - Ack/Nak protocol and replay pipeline in Murphi
     - Invariants in the models, run by rumur (``make model``)
     - Exists
   * - prim
     - Primitives in ``rtl/prim``
     - Independent models in the bench, cocotbext-pcie CRC vectors
     - Exists
   * - dll
     - ``wk_dll``
     - Link partner model written from the specification
     - Exists
   * - ingress
     - ``wk_tl_ingress``
     - Model of the checks and routing
     - Exists
   * - voq
     - ``wk_voq`` with ``wk_order``
     - Scoreboard of the ordering and packing rules
     - Exists
   * - sched
     - ``wk_sched``
     - VOQ occupancy model, NumPy and SciPy matching model
     - Exists, with ``make sched-perf``
   * - switch_out
     - ``wk_xbar``, ``wk_reasm``, ``wk_tl_egress``
     - Splitting and ledger model from the Base Specification
     - Exists
   * - host
     - ``wk_host_bridge``
     - AXI memory model, CPU driver, tracker stand-in
     - Exists
   * - tracker
     - ``wk_cpl_tracker``
     - Tag and timeout model
     - Exists
   * - peer_table
     - ``wk_peer_table``
     - Entry and reservation model, UR completions from the Base
       Specification
     - Exists
   * - cfg
     - ``wk_cfg``
     - Register tables of the specification
     - Exists
   * - contain
     - ``wk_contain``, ``wk_scrub``
     - Sequence model with stand-in units
     - Exists for ``wk_contain``. ``wk_scrub`` is tested in the scrub bench
   * - top
     - ``wk_rc``
     - Transaction-level reference model, link partner and endpoint models,
       AXI memory and CPU models
     - Exists, with ``make latency`` and ``make link-util``
   * - partner
     - Link partner models (``wk_lp_phy``, ``wk_lp_dll``, ``wk_lp_endpoint``)
     - A root port side written from the Base Specification, a reference
       memory image, the specification's CRC examples
     - Exists
   * - scrub
     - ``wk_scrub``
     - Stand-in memories, models of the pass rule and the logs
     - Exists

Model checking (model)
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Model
     - Checks
     - Status
   * - ``wk_acknak``
     - Sequence space of 8 with at most 4 outstanding, corrupting and lossy
       channel both ways. In-order delivery exactly once, replay buffer entries
       freed only after their Ack, a legal Ack or Nak never flagged as a
       protocol error, no deadlock
     - Exists
   * - ``wk_replay_pipe``
     - Replay read pipeline with SECDED word states, scrub read-modify-write,
       containment at any cycle, Ack and Nak during a replay, a Nak while the
       scrubber corrects the word being replayed, wrap inside a replay.
       A replayed TLP is bit-identical or nullified, the write-back never
       overwrites newer data, no entry is read after it is freed
     - Exists

Each counterexample found becomes a directed test of the dll bench.

Formal proofs (formal)
----------------------

``make formal`` runs SymbiYosys on small harness modules in
``dv/formal/<proof>``. Each harness instantiates one unit, resets it in the
first cycle (``tmr_reg`` instead starts from any state with at most one copy
upset), leaves its inputs free apart from the stated assumptions, and states
each property as an immediate assertion of one expression. A full proof holds
in every reachable state. A bounded proof holds for the stated number of
cycles after reset and says nothing beyond them. Where a property is about one
entry, tag or cell, the solver chooses which one, so the proof covers them
all. A proof that fails, ends undecided or runs past its time bound fails
``make formal``, unless it is listed in ``FORMAL_KNOWN_FAIL`` and in the
README known issues.

Every property also has a concurrent assertion in the unit's bound checker in
``dv/chk``, so the unit benches and the top-level tests check it in simulation
as well. The last column names them.

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 14 16

   * - Proof
     - Unit and size
     - Properties
     - Kind
     - Checker twin
   * - ``fifo/depth4``, ``fifo/depth2``
     - ``wk_fifo``, 4 bits wide, 4 and 2 entries
     - Every pop returns the oldest entry not yet popped. The count follows
       pushes and pops and never exceeds the depth, and ``in_ready`` and
       ``out_valid`` follow the count
     - Full, abc pdr
     - ``wk_fifo_chk``: ``a_order``, ``a_count_update``, ``a_no_overflow``,
       ``a_ready_tracks_count``, ``a_valid_tracks_count``
   * - ``tmr_reg``
     - ``wk_tmr_reg``, 3 bits
     - From any state in which at most one copy differs, ``q`` is the
       majority, and one cycle later the copies agree and hold the write or
       the majority. ``disagree`` is raised exactly when the copies differ
     - Full, abc pdr
     - ``wk_tmr_reg_chk``: ``a_outvoted``, ``a_next``, ``a_resync``,
       ``a_disagree``
   * - ``peer_table``
     - ``wk_peer_table``, 4 entries, 2 lanes, 3-bit age
     - No overflow. The used count equals the entries held, so each entry is
       freed exactly once. The reservation count equals the reservations not
       yet arrived plus the arrivals not yet returned. The free count never
       offers an entry that is held or reserved. An arriving request never
       takes a held entry, and two lanes never take one entry. No completion
       is offered for an orphaned entry, and only held entries are orphaned
       or marked as queued, with every requester level, completion report
       and flush end free. The Byte Count that an entry would answer with
       never grows while it holds one request
     - Full, abc pdr
     - ``wk_peer_table_chk``: ``a_no_overflow``, ``a_used``, ``a_reserved``,
       ``a_free_safe``, ``a_slot_free``, ``a_slots_differ``,
       ``a_orphan_silent``, ``a_orphan_held``, ``a_pending_held``.
       ``a_count_down`` is in the proof harness only
   * - ``sched_grant``
     - ``wk_sched_grant``, 9 ports
     - The grants form a matching. A pair is granted exactly when it passes
       revalidation in phase 3: non-zero weight, reassembly space, neither
       port blocked or held, and the head's credits, taken from the peer
       table for a non-posted head from a root port. A two-cell grant also
       needs the second cell's credits, the same class, two cells and
       ``pool_two``. The crossbar selection and the reservations agree with
       the grants
     - Full, k-induction of depth 2
     - ``wk_sched_chk``: the partial permutation assertions,
       ``a_revalidated``, ``a_pair_revalidated``, ``grants_agree``
   * - ``cpl_tracker``
     - ``wk_cpl_tracker``, 64 tags, with the time base and the expiry stamps
       cut free, so any tag may expire in any cycle
     - A tag is granted only while free. A final completion or an end
       happens only while its tag is held and carries its generation, never
       twice, and a result and an end never share a cycle. A request departs
       input 8 only while its tag is held
     - Bounded, 16 cycles
     - ``wk_cpl_tracker_chk``: ``a_grant_free``, ``a_final_once``,
       ``a_end_once``, ``a_one_commit``, ``a_depart_in_use``
   * - ``order/np``, ``order/cpl``
     - ``wk_order`` for input 0, the non-posted and the completion head of
       VOQ 0, other heads free
     - A head of the class that is chosen in phase 2, and is neither a
       continuation nor relaxed (RO or IDO), had no posted TLP of its VOQ
       ahead of it when its verdict was taken. The posted counts of the
       engine equal those of the harness. The posted TLPs ahead of a head are
       its stamp less the posted TLPs that have left, when that is within the
       queue, so the proof also covers the wrap of the 12-bit stamps
     - Full, k-induction of depth 6
     - ``wk_voq_chk``: ``a_after_posted`` for every VOQ, and
       ``a_head_phase`` for the proof's assumption
   * - ``contain_seq/bounds``
     - ``wk_contain_seq`` with bounds of 3 to 5 cycles and a raise bound of
       6, every done input, request, link, reset and release free
     - Every valid is high for at most its stage bound, and every stage is
       held for at most its raise bound plus its valid bound.
       ``reasm_force`` only with ``reasm_valid``
     - Full, k-induction of depth 20
     - ``wk_contain_chk``: ``a_flush_bound``, ``a_reasm_bound``,
       ``a_tags_bound``, ``a_answer_bound``, ``a_force_valid``
   * - ``contain_seq/turns``
     - As ``contain_seq/bounds``
     - A port waiting for a stage sees at most seven grants of it to other
       ports. With the stage bounds this gives the sequence bound, which
       ``a_sequence_bound`` checks in simulation
     - Bounded, 26 cycles
     - ``wk_contain_chk``: ``a_sequence_bound``
   * - ``voq_free``
     - ``wk_voq_free`` at its full 512 cells, with its SECDED memory replaced
       by a model of the same read timing in which any read may be
       uncorrectable (``dv/formal/voq_free/wk_ecc_ram.sv``)
     - A cell is never handed out while the store holds it. The free count
       plus the cells held plus the cells lost to uncorrectable words is 512.
       The harness adds the invariants that the induction needs: where the
       followed cell can be, the stack and spill limits, and the fill in
       flight
     - Full, k-induction of depth 2
     - ``wk_voq_chk``: ``a_no_double_alloc``, ``a_no_double_free`` (the
       proof's assumption), ``a_free_count``

The proofs assume what the neighbouring units guarantee. The peer table sees
reservations of at most its free count, arrivals only against a reservation,
returns only after the arrival, and no ``rsv_clear``. The grant stage sees a
matching from stage B. The ordering engine sees at most 2,044 posted TLPs
queued in a VOQ (511 cells of four TLPs each), posted departures only of
queued TLPs, and a valid head that changes only in phase 1, after the grant
of phase 0 has taken the one before it. No VOQ is cleared and the input is not
reinitialized. The free list sees returns only of cells it handed out,
each once, while ``push_room`` is asserted, and no other traffic in a cycle of
``reinit``. The checker twins test these assumptions in simulation where the
checker can observe them.

Not proved formally: the IDO relaxation, which needs the posted counts per
requester hash, the merge and fill stages of the scheduler, where a bounded
run over three timeslots does not finish within the time bound, and the
tracker's limit of timeout plus one sweep, which needs the depth of the
prescaler. Their properties are checked in simulation by the voq bench,
``wk_sched_chk`` and ``wk_cpl_tracker_chk``.

Primitives (prim)
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``ram_1rw``
     - Random read and write against an array model, read latency of one
       cycle, data held when not enabled
     - Exists
   * - ``secded``
     - All single-bit errors corrected, random double-bit errors detected,
       against an independent encoder in the bench
     - Exists
   * - ``ecc_ram_traffic``
     - Random functional traffic with two-cycle reads against a model
     - Exists
   * - ``ecc_ram_errors``
     - Single-bit and double-bit errors forced into the array give corrected
       data with ``rd_sbe`` and a flag with ``rd_dbe``
     - Exists
   * - ``ecc_ram_scrub``
     - The scrubber corrects a forced single-bit error in place
     - Exists
   * - ``ecc_ram_race``
     - A functional write between a scrub read and its write-back cancels the
       write-back
     - Exists
   * - ``ecc_ram_wrap``
     - The scrub address wraps over all words
     - Exists
   * - ``ecc_ram_reset``
     - Reset in mid-traffic and an access in the first cycle after it
     - Exists
   * - ``ecc_ram_dbe_once``
     - A double-bit error left in a word is reported by the scrub once over
       three passes and flagged by every read, and again after a write and a
       new upset or after a second bad lane
     - Exists
   * - ``ecc_ram_dbe_words``
     - Two and then six words with a double-bit error left in place. Words
       beyond the four kept are reported on every pass until a write frees an
       entry
     - Exists
   * - ``tmr_reg``
     - An upset in each copy is outvoted and resynchronized, an upset in the
       cycle of a write, disagreement reporting
     - Exists
   * - ``lfsr``
     - Full period at a small width, reseed from a forced all-zero state
     - Exists
   * - ``lcrc``
     - LCRC per beat and per short last beat against a bit-serial reference
       and known vectors
     - Exists
   * - ``crc16_dllp``
     - DLLP CRC against a bit-serial reference and cocotbext-pcie vectors
     - Exists
   * - ``fifo``
     - Random back-pressure against a queue model, all depths used
     - Exists

Cover points: each SECDED syndrome of one bit, a double-bit error in each
64-bit lane, the scrub race in both orders, each FIFO full and empty with a
transfer in the same cycle.

Data link layer (dll)
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``fc_init``
     - FC_INIT1 and FC_INIT2 sequence, resend period, DL_Active on InitFC2,
       UpdateFC or a TLP, advertised values
     - Exists
   * - ``rx_in_order``
     - Accepted TLPs reach the ingress once each with a good verdict, and
       Acks carry NEXT_RCV_SEQ - 1 within ACK_LIMIT
     - Not built under this name. ``traffic`` checks delivery and
       ``dllp_priority`` the Ack timing
   * - ``rx_bad_lcrc``
     - Bad LCRC and sequence gaps give one Nak until a TLP is accepted
     - Exists
   * - ``rx_duplicate``
     - A duplicate is dropped and acknowledged at once
     - Exists
   * - ``rx_nullified``
     - A TLP with an inverted LCRC is dropped with no Nak and no error
     - Exists
   * - ``nak_ackd_seq``
     - Nak(ACKD_SEQ) replays all unacknowledged TLPs and raises no error
     - Exists
   * - ``ack_repeat``
     - A repeated Ack after a timer replay does nothing
     - Exists
   * - ``acknak_invalid``
     - An Ack or Nak outside the valid range raises ERR_DL_PROTOCOL and is
       ignored
     - Exists
   * - ``seq_wrap_replay``
     - A replay that crosses sequence number 4095 to 0 is bit-identical
     - Exists
   * - ``nak_mid_replay``
     - A Nak during a replay restarts it, an Ack during a replay skips the
       freed TLPs
     - Exists
   * - ``nak_storm``
     - Repeated Naks, REPLAY_NUM counting, rollover pulses ``link_retrain``
       and raises ERR_REPLAY_ROLLOVER
     - Exists
   * - ``dllp_drop_dup``
     - Dropped and duplicated Acks and UpdateFCs, bad DLLP CRC
     - Exists
   * - ``replay_timeout``
     - Withheld Acks start a replay at REPLAY_LIMIT with ERR_REPLAY_TIMEOUT
     - Exists
   * - ``replay_sbe``
     - A single-bit error in a replay read is corrected and the TLP is
       unchanged
     - Exists
   * - ``replay_dbe``
     - A double-bit error in a replay read nullifies the TLP, counts it once
       as uncorrectable and raises ERR_UNCORR_INTERNAL
     - Exists
   * - ``replay_dbe_tail``
     - A double-bit error in replay-buffer bytes beyond the packet leaves the
       closing beat zero beyond ``tx_nbytes``, with a complemented LCRC
     - Exists
   * - ``replay_dbe_split_lcrc``
     - A nullified replay whose LCRC spans two words carries exactly its
       complement
     - Exists
   * - ``nak_scrub_replay``
     - A Nak arrives while the scrubber corrects the word being replayed
     - Exists
   * - ``unacked_limit``
     - New TLPs wait at 2048 unacknowledged and when the buffer is full
     - Exists
   * - ``dllp_priority``
     - Ack or Nak, then UpdateFC, then TLPs, DLLPs only between packets
     - Exists
   * - ``link_down_replay``
     - Link down in mid-replay discards the buffer and counts each
       unacknowledged TLP in one report
     - Exists
   * - ``link_down_none``, ``link_down_one``, ``link_down_many``
     - Link down with 0, 1 and 239 TLPs unacknowledged gives the exact count
       in one report, complete before the shortest port reset sequence ends
     - Exists
   * - ``reset_mid``
     - Reset in mid-traffic and a TLP in the first cycle after it
     - Exists
   * - ``reset_partner_active``
     - Block reset alone with the partner in DL_Active and a TLP packet cut
       short. ``link_disable`` is high for the stated time, the partner's
       link goes down and the link returns to DL_Active
     - Exists
   * - ``traffic``
     - TLPs both ways on a clean link, each delivered once, no replay, Acks and
       UpdateFCs sent, no error
     - Exists
   * - ``egress_nullify``
     - A TLP withdrawn by the egress uses no sequence number and reaches the
       link once, nullified
     - Exists
   * - ``egress_gaps``
     - Gaps of the egress inside TLPs cut packets short on the link, and every
       TLP still arrives once and in order through the replays
     - Exists
   * - ``tx_latency``, ``rx_latency``
     - The data link layer's share of the idle latency, 2 cycles each way
     - Exists
   * - ``rx_short_stream``
     - 12-byte TLPs from the partner back to back cross the receive stream in
       the link time of their packets and the partner's DLLPs
     - Exists (fails)
   * - ``rx_hold_catch_up``
     - A run of 64 DLLPs fills the physical layer's hold, the TLPs behind it
       are presented one beat per cycle until the hold drains, and every TLP
       and DLLP takes effect once and in order
     - Exists
   * - ``rx_hold_overflow``
     - A run past the hold's bound loses a TLP and retrains the link, the
       block Naks the next TLP and raises ERR_BAD_TLP as the receive rules
       give, and the partner's replay delivers every TLP once and in order
     - Exists
   * - ``ack_mid_replay``
     - An Ack during a replay frees packets ahead of the walk, which skips them
       and reads no freed word
     - Exists
   * - ``scrub_race``
     - A framer write to a word between its scrub read and write-back cancels
       the write-back
     - Exists
   * - ``replay_backpressure``
     - Link not ready during a replay, with reads held to the free FIFO entries
     - Exists
   * - ``buffer_full``
     - Small TLPs with Acks trickled one TLP at a time fill the replay buffer
       to its limit, then all are delivered
     - Exists
   * - ``contain_mid_replay``
     - Containment during a timer replay raises link disable and counts the
       replay discards exactly, in one report, and the link comes back after
       release
     - Exists
   * - ``retrain_width``
     - Retrain to Gen2 x2 under traffic, with rate and width following
     - Exists

Cover points: REPLAY_NUM at each value, rollover, a replay across the wrap,
Nak and Ack during a replay, each DLLP type received and sent, each ACK_LIMIT
column reached, the 2048 limit and a full buffer, a Nak with the scheduled
flag already set.

Ingress transaction layer (ingress)
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``route_window``
     - Memory requests routed through memory and prefetchable windows, own
       window UR, Memory Space Enable, overlap precedence
     - Exists
   * - ``route_id``
     - Completions and ID-routed messages by bus range, bus 0 to the host
     - Exists
   * - ``malformed``
     - Each malformed condition is discarded with ERR_MALFORMED and its
       header
     - Exists
   * - ``unsupported``
     - Each unsupported request, with a UR completion for non-posted ones
     - Exists
   * - ``messages``
     - INTx wires, ERR messages, quietly dropped codes, unsupported codes
     - Exists
   * - ``err_fatal_codes``
     - ERR_FATAL as 32h and as 33h raises ERR_MSG_FATAL without a header
     - Exists
   * - ``poisoned``
     - Poisoned TLPs forwarded to peers, handled toward the host
     - Exists
   * - ``lcrc``
     - A TLP with a bad verdict leaves no trace downstream
     - Exists
   * - ``overflow``
     - A TLP beyond the advertised credits raises ERR_RCV_OVERFLOW
     - Exists
   * - ``credits``
     - Advertised values and credit return totals back to the initial values
       when idle
     - Exists
   * - ``contain``
     - Nothing is accepted while the port is contained or in port reset
     - Exists
   * - ``fc_init2``
     - TLPs that the link delivers in FC_INIT2, while the port is still
       blocked toward the other inputs, reach the store
     - Exists
   * - ``reset``
     - Reset in mid-traffic, initial credits after it
     - Exists
   * - ``random``
     - Random legal and illegal TLPs against the check and routing model
     - Exists

Cover points: each row of the ingress check table, each message routing and
code group, each window kind claimed, a bus claimed by two ports.

VOQ and ordering engine (voq)
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``pack_rules``
     - Small TLPs share a cell only under the packing rules
     - Exists
   * - ``pack_relaxation``
     - A cell with a relaxed and a strict completion waits for earlier posted
       TLPs
     - Exists
   * - ``posted_pass_np``
     - Posted TLPs pass non-posted heads that lack credits
     - Exists
   * - ``ido_ro_pass``
     - RO and IDO relaxations pass when allowed and never otherwise
     - Exists
   * - ``continuation_credits``
     - Continuation cells move without credits
     - Exists
   * - ``claim``
     - A large head claims the class after CLAIM_WAIT and is served
     - Exists
   * - ``head_split``
     - A TLP above the egress MPS is split as it enters the store, each piece
       with its own credits
     - Exists
   * - ``split_write``
     - A 512-byte write 4 bytes past a 128-byte boundary at MPS 128 becomes
       five pieces and returns PH 1 and PD 32
     - Exists
   * - ``split_completion``
     - Completions split at the RCB, Byte Count and Lower Address of every
       piece
     - Exists
   * - ``split_digest``
     - A write with a digest above the egress MPS is never split
     - Exists
   * - ``split_credit_burst``
     - Split writes, then one-cell writes to the header credit limit, with
       returned credits equal to those consumed
     - Exists
   * - ``split_align_link``, ``split_align_beat``
     - Writes and completions split at every DW offset from a piece boundary
       at MPS 128 and 256 lose no beat at the Gen3 x4 rate or at one beat per
       cycle
     - Exists
   * - ``split_follow_link``, ``split_follow_beat``
     - An unsplit TLP right behind a split one arrives whole
     - Exists
   * - ``split_cut_replay``
     - A split write cut short by the link returns nothing, and its replay
       returns the credits of its own length
     - Exists
   * - ``split_stream_link``
     - Streams of 30 of the shortest TLPs that split into three pieces at MPS
       128, alone and between one-beat reads and two-beat writes, at the Gen3
       x4 rate, lose no beat and arrive in their pieces
     - Exists
   * - ``split_stream_sweep``
     - Streams of six identical split TLPs at the Gen3 x4 rate, writes with
       both header sizes and completions at both RCBs, every length from MPS
       + 1 DW to 2 x MPS + 8 DW up to 128 DW, at every DW offset at MPS 128
       and a quarter of them at MPS 256, lose no beat and arrive in their
       pieces
     - Exists
   * - ``hold_dllp_split``
     - 64 DLLPs, then at once 30 split TLPs of 140 bytes (writes with both
       header sizes and completions at RCB 128), paced as the physical layer
       that holds up to 384 bytes and then presents one beat per cycle, lose
       no beat and arrive in their pieces
     - Exists
   * - ``hold_short_split``
     - The same with 300 TLPs of 12 bytes ahead of each stream
     - Exists
   * - ``hold_split_sweep``
     - Ten copies of every split TLP of ``split_stream_sweep`` at MPS 128,
       behind a run of DLLPs that fills the hold to 382 bytes, lose no beat
       and arrive in their pieces
     - Exists
   * - ``credit_stall``
     - A head waiting STALL_LIMIT timeslots raises the stall event
     - Exists
   * - ``flush_ur``
     - Flush toward a port discards posted TLPs and completions, converts
       non-posted requests to re-stamped UR completions, and discards host
       requests at input 8
     - Exists
   * - ``reinit``
     - Reinitialization of a contained input frees each cell once
     - Exists
   * - ``reinit_grant``
     - A grant in the first cycle of the flush is ignored, so no cell is
       freed twice
     - Exists
   * - ``reject_release``
     - A rejected TLP of up to 9 cells returns its cells
     - Exists
   * - ``dbe_uerr``
     - A double-bit error in a bank word flags all beats of the cell
     - Exists
   * - ``host_admit_rate``
     - The host input admits at most one TLP every two cycles
     - Exists
   * - ``depart_kill``
     - Every first beat of a host request leaving input 8 is checked against
       the tracker and carries the kill flag exactly when its tag has ended
     - Exists
   * - ``credit_return_idle``
     - Returned credits total the consumed credits when idle
     - Exists
   * - ``basic``
     - Mixed TLPs to all outputs
     - Exists
   * - ``mps_change``
     - MPS raised with pieces queued, which keep their size
     - Exists
   * - ``throughput``
     - Sixty-four one-cell units leave one per timeslot
     - Exists
   * - ``scrub``
     - Every memory of both inputs gets scrub slots under full traffic
     - Exists
   * - ``reset_mid``
     - Reset in mid-traffic and a TLP in the first cycle after it
     - Exists
   * - ``random``
     - Random TLPs with bad ones, MPS changes and credit starvation
     - Exists
   * - ``host_reinit_link``, ``host_reinit_desc``, ``host_reinit_free``,
       ``two_cell_host_reinit``
     - A double-bit error in a queue memory of input 8 reinitializes it once
       the started TLPs have crossed. Queued requests are left to the
       tracker, other TLPs are counted, no cell is leaked and every credit
       returns
     - Exists
   * - ``host_scrub_link``, ``host_scrub_desc``, ``host_scrub_free``
     - A double-bit error that only the scrubber reads in a queue memory of
       input 8 reinitializes it as one on a functional read does
     - Exists
   * - ``flush_stress``
     - Flushes of random ports and reinitializations of the input with small,
       split and packed TLPs and two-cell grants in flight, a grant in the
       flush cycle in half of them. Each cell is handed out and returned once,
       and a TLP half across is counted by the output only
     - Exists
   * - ``flush_mid_cell``
     - A reinitialization requested while a cell crosses, or while a two-cell
       grant is read from the banks, lets those cells cross whole and frees
       none of them into the reinitialized free list
     - Exists
   * - ``ur_return``, ``ur_return_discard``
     - A UR completion of the ingress for each kind of rejected non-posted
       request returns one non-posted header credit and nothing else, when
       it leaves and when it is discarded toward its blocked port
     - Exists
   * - ``ur_return_many``
     - Three advertisements of UR completions within the non-posted header
       credits keep the class going, no completion credit returns, and
       memory reads still pass afterwards
     - Exists
   * - ``ur_ido``
     - UR completions made in a flush and at the verdict carry IDO only when
       the request had it and IDO Completion Enable of the input's port is set
     - Exists
   * - ``cpl_report``
     - Each completion is reported once to the forwarded-request table as
       queued or dropped, with its header, and each flush end once
     - Exists
   * - ``dbe_bank0_beats``, ``dbe_bank1_beats``
     - Every beat read from a bank word with a double-bit error carries
       ``uerr`` on either lane and no other beat does, and input 8 stops
       counting a request whose header was flagged
     - Exists
   * - ``link_rate_16_byte``, ``link_rate_12_byte``
     - A stream of one-beat TLPs of 16 or 12 bytes at the Gen3 x4 rate, with
       each TLP started in the cycle after the one before whenever the link
       allows, loses no beat
     - Exists (``link_rate_12_byte`` fails)
   * - ``one_beat_fresh_cells``
     - One-beat TLPs in new cells every two cycles, with two-cell grants
       reading bank 0, lose no beat and overflow no bank write queue
     - Exists
   * - ``one_beat_then_two``
     - One-beat reads each followed at once by a two-beat write, in the
       cadence of the receive stream at its full rate, lose no beat
     - Exists

Cover points: a cell packed full, a packed cell sealed by a grant in the
commit cycle, each relaxation passing, a claim held and released, a flush with
each class queued.

Scheduler (sched)
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``stale_regrant``
     - Two one-cell VOQs of one input take two timeslots and no cell is
       granted twice
     - Exists
   * - ``single_input``, ``single_edge``, ``zero_weights``, ``ties``
     - Matching of small cases against the maximal matching rules
     - Exists
   * - ``revalidate``
     - A pair whose weight went to zero after the snapshot is dropped
     - Exists
   * - ``reservation``
     - Reservation outputs match the granted need
     - Exists
   * - ``random``, ``perm_uniform``
     - Random weights, uniformity of the permutation generator
     - Exists
   * - ``lfsr_reseed``
     - An LFSR forced to zero is reseeded
     - Exists
   * - ``reset_mid``
     - Reset in mid-run and a grant in the first timeslot after it
     - Exists
   * - ``full_tie``
     - With every draw weight equal, iteration 1 draws the permutation's
       matching, input i to p_1(i)
     - Exists
   * - ``zero_input``
     - An input whose weights are all zero is never drawn
     - Exists
   * - ``heavier_request``
     - Of two requests for one output, the heavier is granted in the draw
     - Exists
   * - ``emptied_edge``
     - Iterations 2 to 4 never draw an edge whose last cell the merged S(t-1)
       takes
     - Exists
   * - ``saturation``
     - Weights held at the 10-bit saturation are matched and granted every
       timeslot
     - Exists
   * - ``sched-perf`` (make target)
     - 100,000 timeslots each of uniform and diagonal traffic at 0.9 load,
       against the targets of the interface specification, and the model's
       variants of the algorithm on the same arrivals
     - Exists

Host bridge (host)
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``write_split``
     - Runs of strobes, 512-byte cuts, B after all writes entered the input
     - Exists as ``wr_split``
   * - ``write_blocked``
     - Each memory write of a burst to a blocked port counted in
       DISCARD_POSTED of that port, and writes in flight when a port becomes
       blocked reach the input or are counted, never both
     - Exists as ``wr_blocked``
   * - ``read_id_order``
     - R order per ID, interleaving across IDs
     - Exists as ``rd_order``
   * - ``read_64_outstanding``
     - Sixty-four 4096-byte reads with different IDs outstanding at once
     - Exists as ``rd_many``
   * - ``same_id_buffer_full``
     - Same-ID reads fill the read buffer and the next AR waits
     - Exists as ``rd_buffer``
   * - ``fixed_wrap``
     - FIXED bursts as one request per beat, WRAP as the container in wrap
       order, narrow INCR and WRAP as one request each (the request count is
       checked), and byte beats joined into one write
     - Exists
   * - ``decerr``
     - Unmapped addresses and bad register bursts
     - Exists
   * - ``host_arbitration``
     - CPU requests complete within a bound while read completions saturate
     - Not built yet
   * - ``mgr_write_order``
     - Posted writes in order per input, reads and completions wait for B
     - Exists as ``in_write``
   * - ``mgr_read_cpl``
     - DMA reads answered as completions, whole when they fit the MPS and
       otherwise cut by MPS and RCB, SLVERR and DECERR mapped to CA and UR
     - Exists as ``in_read``, ``in_read_whole`` and ``in_error``
   * - ``reset_first_cycle``
     - No channel accepts during reset and initialization, an access in the
       first cycle after
     - Exists as ``reset``
   * - ``b_timing``
     - No B response ahead of its memory writes with input 8 stalled,
       configuration and register writes answered after their completion
     - Exists
   * - ``cfg``
     - Type 0 and Type 1 configuration requests with UR, CA and poisoned
       completions
     - Exists
   * - ``timeout``
     - Requests never answered, late completions after the tag ended, a request
       dropped in the output register
     - Exists
   * - ``in_ar_stall``
     - DMA writes and a CPU read complete while AR is held off with inbound
       reads waiting
     - Exists
   * - ``in_reorder``
     - DMA reads from every port against a memory that reorders and
       interleaves IDs, with SLVERR and DECERR pages
     - Exists
   * - ``r_stall``
     - DMA writes complete and output 8 never waits inside a completion while
       the CPU stalls R in the middle of 512-byte completions
     - Exists
   * - ``in_ar_lag``
     - DMA writes complete with AR held while output 8 starts reads on a late
       ``host_ready``
     - Exists
   * - ``msi``
     - MSI writes enter input 8 unchanged among CPU requests and completions,
       and reach host memory from output 8
     - Exists
   * - ``in_ar_many``
     - 192 short reads of eight ports wait behind a held AR and are all
       answered after it opens
     - Exists
   * - ``in_interleave``
     - 4 KB reads of eight ports with reads of at least four on AR together,
       then short reads of at least six, under a memory that answers after
       300 to 500 cycles, reorders IDs and interleaves beats. RREADY never
       drops and the buffer's scrubber is served within 16 cycles
     - Exists
   * - ``in_stale_random``
     - Random closures of random ports in mid-traffic and after the bridge
       has settled, with the exact stale count of the settled ones
     - Exists
   * - ``rd_many_large``
     - Sixty-four 4 KB CPU reads answered with 512-byte completions on a late
       ``host_ready``
     - Exists
   * - ``in_stale_contain``, ``in_stale_reset``
     - Reads and writes of a port outstanding when it closes for 600, 40 or 5
       cycles, and a read taken while it is closed, are consumed and counted
       without completions. Reads reusing the tags afterwards get their own
       data
     - Exists
   * - ``in_error_one``
     - SLVERR ends one read among eight outstanding, and only that read
     - Exists
   * - ``in_dma_pattern``
     - The top bench's DMA pattern of writes and reads at a dword offset,
       with RCB 64 and 128
     - Exists
   * - ``in_read_pass``
     - Reads of other ports pass reads of a port that wait for a held B, and
       complete before the B returns
     - Exists
   * - ``in_stale_wrap``
     - A read that waits through 16 closures of its port is never sent
     - Exists
   * - ``in_stale_held``
     - Completions that wait in the bridge while their port closes and
       reopens never enter input 8
     - Exists
   * - ``rd_ring``
     - Rounds of 22 FIXED, WRAP and INCR reads on ARIDs 0 to 7 (76 requests),
       each followed by a 4-beat and a 2-beat WRAP read, then 1,500 random
       buffered reads. The 64 reservations fill, every read is answered with
       the endpoint's data, and after each part five 4 KB reads of one ID
       are all taken on AR before any data returns
     - Exists
   * - ``rd_digest``
     - Completions with a digest for reads of every dword offset and of 1 to
       8 beats, streamed and buffered, and for configuration reads and writes,
       some with the digest in a beat of its own, each followed by further
       reads
     - Exists
   * - ``in_digest``
     - DMA writes with 3 DW and 4 DW headers, MSI writes of devices and of
       the block, and DMA reads, all with a digest, among CPU reads
     - Exists
   * - ``contain_late_tag``
     - The later beats of a FIXED read, a one-beat read and a configuration
       write that take their tags after the tags step of their blocked port
       are dropped, reported to the tracker and answered once with SLVERR
       (all ones for a read) within 512 cycles of the step
     - Exists
   * - ``in_error_port``
     - Each CA completion of a DMA read raises ERR_COMPLETER_ABORT on
       ``dma_err`` with the requester's port and the completion's header.
       Good reads and a write error raise nothing there
     - Exists
   * - ``init_ready``
     - After a reset in mid-traffic, no AXI ready or valid of either port is
       raised until initialization ends
     - Exists

Completion tracker (tracker)
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``cpl_timeout_same_cycle``
     - A final completion and the timeout in the same cycle: the completion
       wins, one end only
     - Exists
   * - ``cpl_timeout_adjacent``
     - The two one cycle apart in both orders
     - Exists
   * - ``timer_upset_expiry``
     - An upset in one time base copy on the expiry cycle, no early or late
       expiry, disagreement reported
     - Exists
   * - ``stamp_upset``, ``tag_state_upset``
     - An upset in one stamp copy and one tag state copy
     - Exists
   * - ``late_cpl_reuse``
     - A late completion after the tag was reused is unexpected
     - Exists
   * - ``all_tags_busy``
     - The 65th request waits for a tag
     - Exists
   * - ``multi_cpl``
     - Several completions for one read, byte count and lower address
       advancing
     - Exists
   * - ``mismatch_checks``
     - Requester ID, completer port, byte count and lower address mismatches
     - Exists
   * - ``contain_ends_port``
     - Containment ends the tags of one port only
     - Exists
   * - ``timeout_bound``
     - Each expiry between T and one sweep later, over several prescale
       values
     - Exists
   * - ``reset_mid``
     - Reset in mid-traffic and a request in the first cycle after it
     - Exists
   * - ``random``
     - Random traffic over twelve configurations with a containment in each,
       random departure checks, every kind of outcome seen
     - Exists
   * - ``depart_expiry_same_cycle``
     - A departure check in the cycle of the expiry finds the tag ended, one
       a cycle earlier crosses and the request still times out on time
     - Exists
   * - ``depart_then_timeout``
     - A departed request times out as usual, departs only once, and neither
       an ended tag, a stale generation nor a tag whose final completion
       commits in the same cycle departs
     - Exists
   * - ``queued_wrap``
     - A request that times out in input 8 keeps its index out of allocation
       through five more timeouts and an upset in one copy of its held bit,
       until its departure check kills it, and requests still in input 8 are
       released by the flush of their port
     - Exists
   * - ``purge_queued``
     - A reinitialization of input 8 ends each request queued there with an
       error within a pass, ends no request that left or never entered, and
       frees the index of a request that timed out while queued
     - Exists
   * - ``empty_frees_queued``
     - The index of a request that left input 8 without a departure check is
       offered again once input 8 holds no request
     - Exists
   * - ``drop_after_tags``
     - Requests to a contained port granted before, during and after its
       containment pass and then dropped by the bridge each end exactly once,
       with no timeout, within 68 cycles of the drop when no end is held
       back. Requests to another port are untouched
     - Exists

Forwarded-request table (peer_table)
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``fill``
     - The table fills to 32 through reservations with ``free`` at 0 and
       never overflows, then final completions free every entry
     - Exists
   * - ``age``
     - Entries past the age limit leave within one sweep and are logged, and
       a limit of 0 keeps them
     - Exists
   * - ``answer``
     - Every entry answered once with its UR completion and input, with
       back-pressure
     - Exists
   * - ``random``
     - Random reservations, entries, completions of every kind, ticks and a
       reservation clear
     - Exists
   * - ``reset``
     - Reset with entries held, then a request in the first cycle after it
     - Exists
   * - ``long_cut``
     - Long final completions cut off by a reinitialization of input p leave
       their requests to be answered once
     - Exists
   * - ``orphan_answer``
     - Entries of a requester whose port resets while they are held are freed
       by the answers without a UR completion and counted, and the entries
       of other requesters still get their UR completion
     - Exists
   * - ``orphan_enter``
     - Requests entered while their requester's level is high are orphaned,
       those entered after it falls are not, with the fall at random cycles
       around an arrival
     - Exists
   * - ``orphan_complete``
     - An orphaned entry is freed by its real final completion, short or
       long, and is not dropped again by the answers
     - Exists
   * - ``orphan_age``
     - An orphaned entry ages out and is logged like any other
     - Exists
   * - ``orphan_random``
     - Random traffic, completions, ageing and answers with requester levels
       flipping at random cycles, during the answers too
     - Exists
   * - ``drop_free``
     - Final completions that input p drops at the verdict for a blocked
       requester port free their entries, so 32 later requests all enter and
       each request is counted once
     - Exists
   * - ``partial_read``
     - A partly completed 400-byte read at offset 17h is answered with Byte
       Count 167 and Lower Address 00h
     - Exists
   * - ``answer_ido``
     - Answers carry IDO only when the request had it and IDO Completion
       Enable of the requester's port is set
     - Exists
   * - ``flush_free``
     - Final completions that input p queued toward a port are freed by the
       end of the flush toward it, including one cut halfway, and not when
       input p's own flush lost them
     - Exists

Configuration (cfg)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``reset_values``
     - All registers of both configuration functions and the block registers
       at reset
     - Exists
   * - ``access_types``
     - RO, RW, RW1C, W1 and counter behaviour of each field
     - Exists
   * - ``enumeration``
     - The enumeration access sequence of cocotbext-pcie's root complex model
     - Exists
   * - ``datapath_outputs``
     - Windows, bus ranges, MPS, RCB, IDO enables, link controls reach the
       datapath
     - Exists
   * - ``absent_functions``
     - Bus 0 devices 9 to 31 and functions 1 to 7 read all ones
     - Exists
   * - ``reset_first_cycle``
     - Reset and an access in the first cycle after
     - Exists
   * - ``counters``
     - Scheduler, host and scrubber counters under random events, clears and
       saturation
     - Exists
   * - ``interrupts``
     - Each INT_STATUS cause, its enable and the interrupt output, and a cause
       raised in the cycle of its clearing write
     - Exists
   * - ``msi``
     - MSI writes of containment under each MSI Enable and Bus Master Enable
       setting, with back-pressure on the MSI path
     - Exists

Containment and scrubbing (contain)
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``sequence``
     - Steps 1 to 5 with handshakes, REASON, STEP, MSI request
     - Exists
   * - ``mask_enable``
     - Masked and non-contained classes, severity, header log
     - Exists
   * - ``tmr_upset``
     - An upset in one copy of the contained state neither contains nor
       releases
     - Exists
   * - ``release``
     - Release after the sequence, ignored during it
     - Exists
   * - ``link_down_flush``, ``hot_reset_flush``
     - Port reset runs steps 2 to 4 only
     - Exists
   * - ``two_ports``
     - Two ports contained together take each stage in turn
     - Exists
   * - ``bound_steps``
     - A unit that never answers one stage of a port: the stage ends at its
       bound, REASM is forced first, FORCED and INCOMPLETE are logged and
       cleared by the next sequence
     - Exists
   * - ``two_ports_stuck``
     - The first port's reassembly never answers, a second port contained a
       few cycles later flushes meanwhile, both sequences end within their
       bounds
     - Exists
   * - ``credit_stall_contain``
     - A stall event contains its port
     - Exists
   * - ``reset_mid``
     - Reset in mid-sequence
     - Exists
   * - ``scrub_pacing``
     - Each word of each memory is scrubbed within 2^20 cycles
     - Exists as ``pacing`` in the scrub bench
   * - ``scrub_upset_log``
     - ECC and TMR logs and counters
     - Exists as ``upset_log``, ``ecc_count`` and ``ecc_last`` in the scrub
       bench
   * - ``contain_during_flush``
     - Containment during a link down flush gives one flush and then the MSI
     - Exists
   * - ``discard_counts``
     - Discard counters against the model with several events per cycle and
       clears
     - Exists

Scrubber (scrub)
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``pacing``
     - Every word of four stand-in memories scrubbed within 2^20 cycles at 75%
       functional load, SCRUB_PASSES advancing in every 2^20-cycle window, no
       request while disabled
     - Exists
   * - ``pass_count``
     - Passes counted against a model of the pass rule
     - Exists
   * - ``ecc_count``
     - Scrub and functional errors of different memories in one cycle, both
       counters and SCRUB_UNCORRECTABLE
     - Exists
   * - ``ecc_last``
     - ECC_LAST holds the last event, its VALID clear, an event in the cycle of
       the clear
     - Exists
   * - ``upset_log``
     - Several upset sources and groups in one cycle, UPSET_COUNT,
       UPSET_STATUS, UPSET_LAST and their clears
     - Exists
   * - ``reset_mid``
     - Reset in mid-scrub clears every log and counter, and scrubbing resumes
     - Exists
   * - ``same_ram_events``
     - A corrected scrub word and a functional read error of one memory in one
       cycle
     - Exists
   * - ``functional_address``
     - ECC_LAST of a functional read holds its word address
     - Exists

Crossbar, reassembly and egress (switch_out)
--------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``reasm_order``
     - TLPs released whole in release order
     - Exists as ``random``
   * - ``mps_check``
     - TLPs above the current MPS dropped at the egress, counted as discards of
       their class without an error, and refunded
     - Exists as ``mps_discard``
   * - ``uerr_discard``
     - A TLP with a flagged beat is discarded and counted
     - Exists as ``discard``
   * - ``pool_dbe_nullify``
     - A pool double-bit error after transmission started nullifies the TLP
     - Exists as ``pool_dbe``
   * - ``ledger``
     - Credit ledger arithmetic with wrap and infinite classes, back to
       initial values when idle
     - Exists
   * - ``contain_contexts``
     - Containment drops the contexts of one input and all of one output
     - Exists as ``contain``
   * - ``host_quota``
     - Every output 8 quota filled with partial TLPs from all nine inputs
       without a deadlock, each class draining while the others stay full
     - Exists
   * - ``host_release_queues``
     - Posted TLPs at output 8 pass a stalled read
     - Exists as ``host_order``
   * - ``scrub``
     - Every pool word scrubbed under traffic, with single-bit upsets corrected
     - Exists
   * - ``reset``
     - Reset in mid-traffic and a grant in the first cycle after it
     - Exists
   * - ``kill``
     - Killed host requests, alone and packed with live TLPs, are dropped,
       counted against port 8, and return their credits and pool cells
     - Exists
   * - ``short_cells``
     - A root-port output drains two short cells per timeslot, and a waiting
       scrub request of pool bank 0 is answered within 12 cycles
     - Exists
   * - ``link_down``
     - Link down in mid-traffic: every TLP toward the port that missed the
       partner counted once, and the ledger back to the new initial credits
     - Exists
   * - ``contain_stalled``
     - Containment of a port whose link takes nothing, with a full pool,
       ends step 3 within its bound in cycles
     - Exists
   * - ``pool_dbe_second``
     - A double-bit error in a second short cell's word drops only its TLP
     - Exists
   * - ``pool_dbe_scrub``
     - A held write whose word the scrubber found in error is counted in
       DISCARD_UNCORR at containment, the other held writes by class
     - Exists
   * - ``pool_dbe_scrub_packed``
     - In a packed cell only the TLP with beats in the word found in error is
       counted in DISCARD_UNCORR, in bank 0 and in bank 1
     - Exists
   * - ``pool_dbe_scrub_free``
     - An error found in a free cell counts no held TLP in DISCARD_UNCORR
     - Exists
   * - ``pool_dbe_scrub_partial``
     - A partial TLP whose chain holds a word found in error is counted in
       DISCARD_UNCORR at containment of the output's port
     - Exists
   * - ``pool_dbe_fifo``
     - A TLP whose bad beat waits in the output FIFO of a blocked port is
       counted in DISCARD_UNCORR at containment, without an error
     - Exists
   * - ``pool_dbe_scrub_other``
     - A partial TLP from a contained input whose chain holds a word found in
       error is counted in DISCARD_UNCORR of the output's port
     - Exists
   * - ``pool_dbe_scrub_tail``
     - A TLP whose bad beat waits in the output FIFO and whose flagged tail is
       still in the pool is counted in DISCARD_UNCORR once
     - Exists
   * - ``pool_dbe_scrub_race``
     - A scrub report for a word that a new cell wrote after the scrub read
       flags nothing
     - Exists
   * - ``contain_forced``
     - A step 3 forced by the sequencer ends at every output within 64
       cycles, and its late discards are still counted
     - Exists

Link partner models (partner)
-----------------------------

The bench joins the link partner models of root port 2 to a root port side of
its own, with its own CRCs, replay buffer, acknowledgement rules and credit
accounting. The tests are listed in the Link partner models chapter.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``crc``
     - CRC examples of the Base Specification, and the models' packets against
       the bench's
     - Exists
   * - ``traffic``
     - Both directions at Gen3 x4 against a reference image, no replay, every
       credit returned
     - Exists
   * - ``faults``
     - Each injected fault in either direction seen exactly, replays bit for
       bit after a Nak and after the replay timer
     - Exists
   * - ``link``
     - Retraining under traffic, link disable and training again
     - Exists
   * - ``credits``
     - The partner held to the block's credits, and a write beyond its own
       credits flagged once
     - Exists
   * - ``pace``
     - Link bytes per cycle at Gen1 x1, Gen2 x1 and Gen3 x4 within 90% to 101%
       of the lane rate
     - Exists

Top level (top)
---------------

Each top-level test runs the reference model and checks the three invariants.
At the end of a test that has passed so far, the discard counters and
ERR_STATUS of every root port are read and compared with the model's count and
expected errors. Correctable classes are left free unless a test expects them.
A test also fails when the physical layer model of a port has let its hold
pass the bound given under Receive and transmit streams in the `Interface
specification <interface.rst>`_ and lost packets, unless the test sets that
up.
The model keeps a forwarded peer read until its final completion has left, so a
UR answer from the forwarded-request table is accepted only while no final
completion was delivered, and it must carry the Byte Count, Lower Address and
RO still expected. Such an answer is expected once or twice in
DISCARD_NONPOSTED, because the model cannot tell whether the request had been
released at the port's output, where its drop and its table answer are both
counted. Completions for CPU requests of different AXI IDs, or on the read and
write channels, may reach the CPU in any order, so their order is checked only
within one ID and channel.

CI runs the top tests at seed 1. Every top test except ``random_faults`` was
also run at seeds 5 and 6 on the design before the forwarded-request table's
orphan rule, and each passed. Only ``cpu_mem``, ``dma``, ``link_faults``,
``ordering``, ``host_quota``, ``random_all``, ``dma_read_interleave`` and
``random_faults`` draw their stimulus from the seed, so in the other tests a
seed changes only the initial state, which the reset clears.

Some drops can land in more than one counter, and the model accepts each of
them in any counter it can reach. A DMA read of a blocked port that had left
input p but not issued on AR, and a completion built from a read whose data
had all returned but not yet entered input 8, are dropped in the host bridge
and counted in HOST_STALE instead of the port's counters. HOST_STALE must then
reach at least what the port's counters leave out. At the end of a test it is
also checked from both sides. Each R beat and B response of an AXI manager
burst that a closure of its port left outstanding counts once, with a burst
issued and a response returned more than 16 cycles from the closure taken as
certain and the others as possible, because the bridge registers the closure
and the model sees it at the link. A write counts as possibly outstanding
from the cycle it entered the block, because the bridge may take it from
output 8 before its AW. To the possible count are added the reads and
completions of closed ports that the model could not place in another
counter. A TLP that a link down cuts
off in transmission, which the partner reports with the header bytes it got,
already had its sequence number, so it may be counted in DISCARD_REPLAY
instead of its class. The completions of a CPU read that failed on a blocked
port, and whose bytes the CPU never got, are counted at the port if they were
dropped in input p or while output 8 assembled them. They are not counted if
they had reached the host bridge, where the end of their tag discards them.
A write or completion that was split toward a root port is counted once per
piece that had not left, with the pieces cut at the egress MPS that the port
had when the TLP entered.

DISCARD_REPLAY is predicted from the link boundary of each root port. Since
the last entry to DL_Inactive, the model counts the new TLPs whose last beat
the block transferred without ``tx_nullify`` and the Acks and Naks with a good
CRC that were presented to the block. At the next entry, the TLPs not covered
by an Ack are the expected replay discards. An Ack or a packet end within 8
cycles of the entry may fall on either side of it, because the specification
gives no cycle for either. One more TLP may hold a sequence number when a new
packet was cut off or nullified at the entry, or when traffic toward the port
was still held in the block, because the framer may have taken a TLP whose
first beat never reached the link. A replay nullified for a double-bit error
is left out unless an Ack freed it first. The counter must lie between the
sums of these bounds, and the lower bound of an entry applies from the fifth
cycle after it, when the interface specification makes the count final. A TLP
that the block ended on the link and the partner never accepted is counted in
DISCARD_REPLAY, and one with a double-bit error in DISCARD_UNCORRECTABLE.
The model cannot tell which of the held TLPs those were, so the class
counters of the port together may fall short of its certain drops by the
unaccepted TLPs of its entries to DL_Inactive plus its DISCARD_UNCORRECTABLE,
and that shortfall is not asked of HOST_STALE.

An AR burst of the AXI manager is matched to the oldest DMA read of its port
that has not issued. A read that a reset or containment may have flushed is
passed over unless the burst carries its address and length, because the
flush can drop it before AR. A wait for idle ends once the model has nothing in
flight and the bench models have nothing queued. It does not wait for the TLPs
that a link partner queued while its link is held down by containment, Link
Disable, a hot reset or a partner that stops training, because they can leave
only after the link returns.

Most tests start with a short enumeration. It places the same bars and windows
as the full walk of the ``enumerate`` test, but walks the endpoints behind
ports 1 to 7 side by side once the endpoint behind port 0 has shown the space
that one endpoint takes.

Stored-bit upsets reach the block through its storage wrappers only. Every
``wk_ram_1rw`` and ``wk_tmr_reg`` of the block registers itself as an upset
site under its instance path, and a test flips one bit of one word, or of one
copy, at the next falling clock edge.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Status
   * - ``reset_first_access``
     - No channel accepts during reset and initialization, and an AXI access
       in the first cycle after initialization is served
     - Exists
   * - ``reset_mid_traffic``
     - Block reset under full traffic, then normal traffic
     - Exists
   * - ``reset_block_kept``
     - Block reset in mid-traffic after the block registers, the Cache Line
       Size and ERR_MASK of port 2 were changed and port 2 was contained. A
       register read, a read of a former memory window and a bus 0 header
       read are presented in the first cycle after reset. None is accepted
       earlier than 512 cycles after ``rst_n`` rises (the largest memory
       holds 512 words, written one per cycle) or later than INIT_CYCLES +
       16, and no link partner reaches DL_Active earlier than 512 cycles. The
       window read gets DECERR, and every block register, Type 1 header field,
       error register, contained state, header log and discard counter that
       is read shows its reset value. Every ``link_disable`` is still high
       when the three first reads have completed, and all are low once the
       links are back. Enumeration and traffic follow
     - Exists
   * - ``reset_port_kept``
     - Link down, hot reset and Link Disable of port 6 in turn, each in
       mid-traffic, with peer reads held unanswered by its device and a
       header log left by an earlier timeout. Host reads outstanding at the
       reset end with SLVERR and all ones within 6,600 cycles. A memory read,
       configuration read and configuration write that reach the blocked port
       get SLVERR with all ones, OKAY with all ones and SLVERR, each within
       512 cycles of its handshake, and a peer write that reaches it after the
       flush adds exactly one to DISCARD_POSTED. Each peer read gets exactly
       one UR, another port completes a CPU round trip meanwhile, the discard
       counters match the model and never fall, and the header log,
       ERR_STATUS, ERR_MASK and Cache Line Size are kept. Endpoint TLPs and a
       CPU read are presented in the first cycle the link is back, posted
       writes then stay within the partner's new credits, and the partner
       sends no Nak and sees no duplicate, so sequence numbers start again
       at 0
     - Exists
   * - ``reset_blocked_write``
     - Link down, hot reset, Link Disable and containment of port 5 in turn.
       Once each flush has ended, a CPU memory write to the blocked port gets
       OKAY within 512 cycles and adds exactly one to DISCARD_POSTED of the
       port, and a peer write that follows adds one more
     - Exists
   * - ``peer_requester_reset``
     - Port 1's endpoint sends four peer reads to port 2, whose endpoint
       holds them unanswered, then port 1's link goes down and comes back
       with a host read, a peer write and a CPU read presented in the first
       cycle it is back. Containment of port 2 then sends no completion from
       port 2's table to port 1's new link and adds exactly four to
       DISCARD_NONPOSTED of port 2. The host read completes, and after the
       release 32 peer reads reach port 2's endpoint before it answers the
       first, so the table was left empty
     - Exists
   * - ``smoke``
     - One port set up by hand, a memory write and read and a configuration
       read behind them
     - Exists
   * - ``enumerate``
     - Enumeration of the eight root ports and their endpoints as
       cocotbext-pcie's root complex model does it
     - Exists
   * - ``cpu_mem``
     - CPU reads and writes of each burst type, size and ID to each port
     - Exists
   * - ``cpu_cfg``
     - Configuration reads and writes through the ECAM window, absent devices
       reading all ones
     - Exists
   * - ``dma``
     - DMA writes and reads from each port, completions cut by MPS and RCB
     - Exists
   * - ``peer``
     - Peer writes and reads between all pairs of ports
     - Exists
   * - ``latency`` (make target)
     - Idle latency of one 64-byte posted write, at most 48 cycles
     - Exists
   * - ``link_down_mid``
     - Link down under traffic, answers, counted discards, first access after
     - Exists
   * - ``hot_reset``
     - Secondary Bus Reset under traffic, no surprise down error
     - Exists
   * - ``retrain_width``
     - Retrain to another width under traffic, Link Status updated
     - Exists
   * - ``link_faults``
     - Corrupted LCRCs, dropped and duplicated DLLPs, Nak storms from the
       partner
     - Exists
   * - ``timeout``
     - Timeout, retry of the same shape and a late completion, and timeout of
       a request held in the host input by zero credits
     - Exists
   * - ``contain_uncorr``
     - Containment under traffic, including a TLP half across the crossbar,
       release and first access after
     - Exists
   * - ``contain_host_read``
     - A host read queued toward the port at containment is answered once, a
       converted peer read behind posted writes completes
     - Exists
   * - ``contain_peer_table``
     - Peer reads already sent to the port get one UR each at containment
     - Exists
   * - ``ordering``
     - Random traffic with RO and IDO, ordering per pair
     - Exists
   * - ``packed_relaxation``
     - Relaxed and strict completions packed in one cell behind posted writes
     - Exists
   * - ``mps_change``
     - The MPS of a port is lowered from 512 to 128 bytes while 512-byte
       writes wait for its partner's credits. Each is dropped at the egress
       and counted in DISCARD_POSTED, and traffic at MPS 256 afterwards shows
       that no credit leaked
     - Exists
   * - ``mps_split_credits``
     - Port at MPS 128 whose partner advertises PH 1 and PD 8 receives
       512-byte writes from two ports at MPS 512 and from the CPU, each
       as exactly four 128-byte writes
     - Exists
   * - ``continuation_credits``
     - Partner advertising one largest TLP of PD, two inputs writing to it
     - Exists
   * - ``claim_starvation``
     - A 512-byte write completes within a bound against a stream of 64-byte
       writes
     - Exists
   * - ``claim_many_inputs``
     - Seven ports and the CPU send alternating 512-byte and 64-byte writes
       to port 2, whose partner advertises PH 8 and PD 32 and returns
       credits only in 16 of every 256 cycles. Every input claims the posted
       class at output 2, every write arrives in order per source with its
       data, and no source waits longer than 4 x CLAIM_WAIT cycles plus two
       credit return periods and 256 cycles for each of the eight inputs
     - Exists
   * - ``credit_stall``
     - A partner that stops returning posted credits is contained and the
       CPU's writes to other ports complete
     - Exists
   * - ``host_read_stall``
     - AR held off while DMA writes and MSIs reach host memory
     - Exists
   * - ``host_arbitration``
     - CPU requests complete within a bound while DMA read completions
       saturate the host input. The bound of 6000 cycles per write and read
       round trip follows from round robin per TLP at input 8 (the CPU waits
       for at most two TLPs of the other sources) and from one reassembly
       pool of completions (128 cells, about 800 cycles of link time) ahead of
       it at the port, with the rest left for the endpoint and the return
       path
     - Exists
   * - ``cpu_read_buffer``
     - Sixty-four 4096-byte reads with different IDs all outstanding at
       the last AR handshake, then ten 4096-byte reads of one ID,
       returned in order and never more than five outstanding, so the 16
       KB read buffer bounds the reserved reads
     - Exists
   * - ``fixed_wrap``
     - FIXED and WRAP reads and writes to a port
     - Exists
   * - ``init_scrub``
     - From the first reset, with every memory holding the random contents
       that the simulator gives it and no traffic, until every word of every
       RAM has been scrubbed once. No RAM reports a corrected or
       uncorrectable word at its scrub port, SCRUB_PASSES advances,
       ECC_CORRECTED, ECC_UNCORRECTABLE and HOST_UNCORRECTABLE read 0, ECC_LAST
       is not valid, INT_STATUS has no SCRUB_UNCORRECTABLE, HOST_ERROR or
       PORT_CONTAINED, no link is disabled, and no root port has
       ERR_CORR_INTERNAL or ERR_UNCORR_INTERNAL or is contained. Traffic
       follows
     - Exists
   * - ``ecc_double``
     - A double-bit error in each RAM kind. First in the word the RAM's
       scrubber takes next, one root-port kind per port and every kind of
       the host port: ECC_UNCORRECTABLE up by one, ECC_LAST with the kind,
       port, word, uncorrectable and scrub bits, SCRUB_UNCORRECTABLE,
       HOST_ERROR for the host memories, each owning root port contained
       with ERR_UNCORR_INTERNAL and released. Then in every word that held
       TLPs occupy in an input's cell banks and descriptor memory, an
       output's pool banks and a replay buffer: no corrupted TLP delivered,
       the owning port contained, DISCARD_UNCORRECTABLE above zero (except
       for the descriptor memory, which is read ahead, so its error can
       contain the port before a flagged cell crosses) and the discards of
       that port within the model's count. A double-bit error in a replayed
       TLP must end its packet with ``tx_nullify``. In the pool steps every
       held TLP has an upset word, and DISCARD_UNCORRECTABLE must lie between
       the number of those TLPs whose upset words the scrubber or a read had
       reached when ``link_disable`` rose and the number reached when the
       sequence ended. The TLP of each pool cell is taken from the order of
       the bank 0 writes since the writes were held and from the cell count
       of one write piece
     - Passes (seed 1, 84,522 cycles). The pool steps of outputs 6 and 7
       each find two TLPs by the stop and count two, with four upset words
       scrubbed before any read
   * - ``ecc_pool_scrub_one``
     - Thirty-two 256-byte writes at MPS 512 from port 1 are held toward
       port 6, whose partner takes nothing, so each fills five cells of its
       own. A double-bit error is placed in the held bank 0 word of output
       6's pool that the scrubber reaches first. The scrubber must find it
       before any read of the word, port 6 is contained with
       ERR_UNCORR_INTERNAL, DISCARD_UNCORRECTABLE of port 6 is exactly 1,
       every discard of port 6 is within the model's count, nothing reaches
       port 6's partner, ECC_UNCORRECTABLE rises by exactly 1 and ECC_LAST
       holds the word with the uncorrectable and scrub bits. After release a
       CPU round trip and mixed traffic pass
     - Passes (seed 1, 17,478 cycles)
   * - ``ecc_dma_buffer``
     - Four 4 KB DMA reads of port 2 with its link held, so completion data
       waits in the DMA read-data buffer, and a double-bit error in every
       word that waits. Each completion that carries such a word arrives
       with EP set, all others with their data, at least one poisoned
       completion per five words read, ECC_UNCORRECTABLE up by the words
       read, ECC_LAST with the kind, the host port and one of the upset
       words, HOST_ERROR, and no
       containment and no change of HOST_UNCORRECTABLE
     - Exists
   * - ``ecc_scrub_host_queue``
     - For each of the link, descriptor and free-list memories of input 8,
       thirty 256-byte CPU writes and four CPU reads wait at input 8 behind
       port 4's held link when the scrubber finds a double-bit error there.
       Input 8 must reinitialize: the waiting reads end with SLVERR,
       HOST_UNCORRECTABLE rises and stays within the model's count of held
       pieces (two per write at MPS 128, each a TLP of its own), and a CPU
       round trip then passes
     - Exists
   * - ``scrub_dbe_once``
     - A double-bit error in the word that output 3's pool bank 0 scrubs
       next, with no traffic toward port 3, and in the highest free-list word
       of input 5 that nothing has written or read since initialization.
       Both are left in place until each word has had its first scrub visit
       and two more, one per pass, and each containment is released at
       once. ECC_UNCORRECTABLE must rise by exactly 2, each port must set
       PORT_CONTAINED exactly once and send exactly one MSI, neither word
       may be written or read by its owner meanwhile, and after the words
       are put back CPU round trips to both ports and mixed traffic pass
     - Passes (seed 1, 398,872 cycles, each word reported once over three
       visits)
   * - ``intx_msg``
     - INTx and ERR messages from each port
     - Exists
   * - ``scrub_pass``
     - Full peer-to-peer, DMA and CPU traffic until every word of every
       RAM has been scrubbed twice, with each word's scrub visits taken
       from its RAM's scrub port. Each endpoint queues new writes whenever
       its partner holds fewer than eight TLPs, so every link always has a
       TLP to send and no backlog builds up. The longest interval of each
       RAM kind is printed and must not pass 2^20 cycles, SCRUB_PASSES, read
       every 4096 cycles, must advance in every window of 2^20 cycles, and
       the traffic must then drain
     - Exists
   * - ``link_util`` (make target)
     - Link bytes of each egress over the cycles in which the block holds
       a TLP for it (entered at least 48 cycles plus its receive time
       earlier, infinite partner credits), every port writing to two
       others, for whole TLPs of 16 to 524 bytes, against 95% on each
       link
     - Exists
   * - ``link_util_mixed`` (make target)
     - The same for alternating 76-byte and 16-byte TLPs, alternating
       20-byte and 36-byte TLPs, and 68-byte TLPs, the smallest that take two
       cells
     - Exists
   * - ``link_util_reads`` (make target)
     - The same for 12-byte reads with alternating RO, so one read to a cell,
       from ports 0 to 2 to port 3 and from ports 4 to 6 to port 7, measured
       on the links of ports 3 and 7
     - Exists
   * - ``random_all``
     - Random mixed traffic on all ports with back-pressure on all channels
     - Exists
   * - ``link_disable_mid``
     - Link Disable set under traffic, no surprise down error, counted
       discards, and TLPs from the endpoint and a CPU read in the first
       cycle the link is back
     - Exists
   * - ``host_r_stall``
     - Eight 4096-byte CPU reads, R held low after the first beats: 64
       DMA writes and 8 MSIs to host memory still complete
     - Exists
   * - ``host_quota``
     - 512-byte DMA writes and reads from every port, 4096-byte CPU reads
       with slow R, a slow W channel and a containment MSI fill output 8
       from all nine inputs, and all of it drains
     - Exists
   * - ``timeout_cfg_credits``
     - A configuration write held in the host input by a partner without
       non-posted credits gets SLVERR, never reaches the endpoint, and
       adds one to HOST_DISCARDS and HOST_TIMEOUTS
     - Exists
   * - ``timeout_departure``
     - The held configuration write gets its credit at 24 moments around
       its expiry: OKAY only when carried out, carried out or counted in
       HOST_DISCARDS but never both, with both outcomes seen
     - Exists
   * - ``timeout_race``
     - Completions that reach the block at 32 moments around the timeout
       of their read: one response each, OKAY with the data or SLVERR no
       earlier than T and within one sweep, both outcomes seen
     - Exists
   * - ``timer_upset_expiry``
     - An upset in one copy of each time base and sweep register of the
       completion tracker at six moments around the expiry of a read: the
       timeout within T and one sweep, one UPSET_COUNT each
     - Exists
   * - ``upset_tmr``
     - An upset in one copy of every TMR register of the block in turn
       under traffic: UPSET_COUNT up by exactly one (so the copy was
       resynchronized), UPSET_LAST with the register's group and port,
       UPSET_STATUS with that group alone, every group logged at least
       once, INT_STATUS UPSET, no link disabled and no TLP affected
     - Exists
   * - ``ecc_single``
     - A single-bit upset in one word of every RAM, in the word its
       scrubber takes next: ECC_CORRECTED up by one, ECC_LAST with the
       kind, port, word and scrub bit, ERR_CORR_INTERNAL at the owning
       root port, and the stored bit written back. Every RAM kind must be
       found. Then single-bit upsets in every word that held TLPs occupy
       in an input's cell banks, link and descriptor memories and an
       output's pool banks: every TLP delivered intact, ECC_CORRECTED up by
       at least the number of upset words, no link disabled
     - Exists
   * - ``nak_scrub_replay``
     - The replay buffer's next free word is brought within three words of
       its scrub pointer, six TLPs written there are rejected by the
       partner and kept replaying by Naks, and every word they occupy gets
       a single-bit upset. Replays stay bit-identical to the first
       transmission, every held word is written back by the scrubber,
       at least one scrub correction falls within 8 cycles of a replay
       read of the same word, no uncorrectable error, and ECC_CORRECTED
       covers every word
     - Exists
   * - ``dma_read_interleave``
     - Eight 4096-byte DMA reads, one per root port, at once against a
       host memory that answers each burst 300 to 450 cycles after its AR,
       in any order between IDs and with the R beats of different IDs
       interleaved. AR must carry reads of at least two inputs outstanding
       together, and every completion comes in address order with the
       data returned. R's busy share from the first AR to the last R beat
       is printed
     - Exists
   * - ``dma_stale_link_down``, ``dma_stale_contain``
     - Two DMA reads of port 3 wait on R when its link goes down, or when
       it is contained and released. After the link returns the endpoint
       sends two reads with the same tags to other addresses, and only
       then is R let go. The stale bursts get no completion, the new reads
       get their own data, the endpoint sees no unexpected completion, and
       the stale responses are counted
     - Exists
   * - ``seq_wrap_replay``
     - 4600 writes through one pair of ports with a Nak from each side
       near sequence number 4095, so replays cross the wrap in both
       directions
     - Exists
   * - ``contain_half_xbar``
     - Containment at eight moments while 512-byte writes cross the
       switch both ways, discard counters against the model at each
     - Exists
   * - ``contain_peer_sent``
     - Peer reads from two ports already sent on port 1's link, answered
       with exactly one UR each at containment
     - Exists
   * - ``contain_peer_released``
     - A peer read released at output 1 and not yet sent, because port 1's
       partner takes no packet and a 512-byte write waits at the head of the
       link, gets exactly one UR
     - Exists
   * - ``contain_two_held``
     - Ports 1 and 2 contained six cycles apart while port 1's partner takes
       no packet and returns no credit, with writes and a peer read released
       at output 1. Port 1's sequence ends within 4096 cycles of its stop and
       port 2's within 4096 cycles of the later of its stop and port 1's end.
       The peer read gets exactly one UR and both ports' discard counters
       match the model
     - Exists
   * - ``contain_link_down_egress``
     - Port 3's link goes down while a 512-byte write from the block is part
       way across it, and the port is contained while the link is down. The
       CPU read gets SLVERR, the forwarded peer read exactly one UR, and the
       discard counters match the model
     - Exists
   * - ``contain_split_held``
     - Six 512-byte peer writes and one 512-byte CPU write toward port 5 at
       MPS 128, held in the block by a partner that takes no packet, then
       port 5 contained. DISCARD_POSTED rises by exactly 28, four per write,
       and the discard counters match the model
     - Exists
   * - ``replay_discard_link_down``
     - Port 4's partner takes 60 writes and acknowledges none, then its link
       goes down. DISCARD_REPLAY, read five cycles after the link falls,
       has risen by exactly 60, no class counter moves, and the link returns
       and carries traffic
     - Exists
   * - ``replay_discard_contain``
     - As ``replay_discard_link_down`` with 40 writes toward port 6 and a
       containment by TRIGGER. DISCARD_REPLAY, read as soon as CONTAIN_STATUS
       shows the sequence ended, has risen by exactly 40
     - Exists
   * - ``contain_peer_half``
     - Containment at eight moments after a peer read and a 512-byte
       write enter toward port 1, exactly one UR each
     - Exists
   * - ``contain_cpl_held``
     - A completion in input 1, held by the requester's missing
       completion credits, when port 1 is contained: its read still gets
       exactly one answer. Port 1's device must have sent all three
       completions before the containment
     - Exists
   * - ``contain_cpl_race``
     - Containment at twelve moments around the completion of a peer read:
       exactly one answer, the data or a UR, both outcomes seen
     - Exists
   * - ``peer_table_full``
     - Twice as many peer reads as the forwarded-request table holds, from
       four ports to a slow device: never more outstanding on its link than
       the table holds, the table does fill, and 16 posted writes behind them
       arrive while it is full
     - Exists
   * - ``peer_age``
     - A device that never answers peer reads, with PEER_AGE_LIMIT set above
       the requesters' completion timeout: each entry is freed without a
       completion within 32 cycles of its limit, PEER_AGED counts every
       entry, PEER_AGED_LAST holds the last one, and later peer reads to the
       port find free entries
     - Exists
   * - ``random_faults``
     - Random peer, DMA and CPU traffic with RO and IDO, drawn from the
       run's seed, while twelve faults come one at a time at random ports
       and moments, each kind twice in a random order: link down, Secondary
       Bus Reset, Link Disable, containment by TRIGGER with release, a
       single-bit upset in the word that a RAM's scrubber takes next, and an
       upset in one copy of a TMR register. Every port reset or containment
       sequence ends within the bound for one port alone (`Errors and
       containment <errors.rst>`_) with FORCED and INCOMPLETE clear, and the
       endpoint and the CPU access the port in the first cycle it is back in
       DL_Active. The reference model checks every TLP and host response
       throughout. A peer TLP toward a port that is coming back is delivered
       or discarded by the decision rule of the interface specification
       (Resets), no UR from a forwarded-request table reaches a requester
       whose port was reset after it sent the request, and each endpoint
       takes exactly the stale completions that the model expects. At the
       end every discard counter, DISCARD_REPLAY, ERR_STATUS and HOST_STALE
       lie within the model's range. The RAM upset is written back and
       counted in ECC_CORRECTED unless a functional write replaced the word
       first, with ECC_UNCORRECTABLE unchanged, and the TMR upset adds
       exactly one to UPSET_COUNT with its group and port in UPSET_LAST. No
       link is disabled by an upset
     - Exists
   * - ``cpu_read_records``
     - With every device answering 100 cycles after a request arrives and a
       completion timeout of 3,000 cycles, 22 CPU reads on IDs 0 to 7 (eight
       FIXED bursts of 1 to 16 beats among WRAP and INCR bursts, 76 requests
       for 64 tags) are followed by a four-beat and a two-beat WRAP read and
       a register read, and then by 30 rounds of 24 random FIXED, WRAP and
       INCR reads with one device at 1,500 cycles. Every read is answered OKAY
       with the model's data, every round ends within 20,000 cycles, and at
       least 256 reads are accepted behind an older read of their ID
     - Exists
   * - ``cpl_digest``
     - CPU reads answered with completions that carry a digest: 21 DW at
       offset 0Eh followed by a one-beat read of another ID, then every
       completion length modulo four, each pair followed by a register read,
       all answered OKAY within the timeout. DMA writes and reads whose
       requests carry a digest move the written data to host memory and back
     - Exists
   * - ``contain_late_tag``
     - 60 one-beat reads of port 3 wait on a device that answers after 2,000
       cycles, and a FIXED read of eight 2-byte beats takes the last four
       tags, with a one-beat read of port 3 and one of port 4 behind it,
       before TRIGGER contains the port. Every beat to port 3 gets SLVERR
       with all ones, once, no later than 512 cycles after the sequence is
       seen to end, and the read of port 4 gets its data. Reads that reach
       the contained port are answered within 512 cycles of their handshake,
       and reads of the FIXED read's ID work after the release. Then 64
       trials issue a one-beat read from 8 cycles before to 520 cycles after
       a TRIGGER, each answered the same way, with handshakes on both sides
       of the block
     - Exists
   * - ``init_axi_quiet``
     - No AXI manager valid or ready output is high from the rise of
       ``rst_n`` until initialization ends (the first 512 cycles, or until a
       subordinate ready rises), after four resets: with a register read
       presented at once, of an idle block, and with DMA reads waiting on R
     - Exists
   * - ``dma_read_ca_error``
     - A 32-byte DMA read of port 2 whose first R beat is SLVERR gets one CA
       completion with Byte Count 32. Port 2 records ERR_COMPLETER_ABORT with
       that completion's header logged and Non-Fatal Error Detected, without
       report or containment at the reset enables. With non-fatal reporting
       enabled in Device Control and Root Control, PORT_ERROR 2 is set in
       INT_STATUS, and with the class's CONTAIN_ENABLE bit set the port is
       contained with REASON 13, then released and read again
     - Exists
   * - ``split_link_rate``
     - Port 7 at MPS 512 sends, at the link rate, writes of 512 and 508 bytes
       starting 4 bytes past a 128-byte boundary toward port 2 at MPS 128,
       with four-DW and three-DW headers, the completion example of the
       splitting rule and a 436-byte completion at Lower Address 6Dh. Each
       arrives in the pieces of the splitting rule in address order with its
       data, the Byte Count and Lower Address of every completion piece are
       checked, and port 7's partner gets back exactly the credits it used.
       Writes of 196 and 184 bytes toward port 1 at MPS 128, each followed at
       once by a write of 163, 112 or 64 bytes toward another port, arrive
       whole
     - Exists
   * - ``ur_credit_return``
     - Port 5's device sends I/O reads, memory reads in its own window,
       locked reads, AtomicOps, configuration reads and poisoned reads toward
       the host, then 72 more reads in its own window. Each gets a UR
       completion, the partner's credits of every class return to the
       advertised values, and a peer read and a host read then complete
     - Exists
   * - ``peer_cpl_blocked_requester``
     - With PEER_AGE_LIMIT 0, port 2's link goes down with eight of its reads
       in port 5's table, and their completions are discarded at port 2
       (DISCARD_COMPLETION 8). All 32 reads that port 6 then sends reach port
       5's device, and the link down of port 5 answers each once with UR
       (DISCARD_NONPOSTED 32)
     - Exists
   * - ``reset_block_links_up``
     - Block reset in mid-traffic while the link partners stay out of reset
       and in DL_Active, with a register read in the first cycle after
       ``rst_n`` rises. No packet in transmission is cut without
       ``link_disable``, every link goes down and is back in DL_Active
       between 8,192 and 9,216 cycles after ``rst_n`` rises, and enumeration,
       CPU round trips and traffic then pass the model
     - Exists
   * - ``peer_ur_partial``
     - Port 6's device answers a 400-byte read at offset 17h from port 5
       with its first 233 bytes, and port 6 is then contained. The table's
       UR answer carries Byte Count 167 and Lower Address 00h
     - Exists
   * - ``ur_ido_enable``
     - Reads with IDO from port 2 get UR completions from port 4's table at
       its containment, at the verdict toward the contained port and at the
       ingress for port 2's own window. IDO is set on them only while IDO
       Completion Enable of port 2 is set, and never for a request without
       IDO
     - Exists
   * - ``split_cut_short``
     - Writes of 129, 136 and 140 bytes at a 128-byte boundary from port 7
       toward port 2 at MPS 128, each cut short on the link by the next
       packet and replayed after the Nak. Each arrives once in two pieces
       with its data, and port 7's partner gets back exactly its credits
     - Exists
   * - ``split_cpl_stream_link_rate``
     - The device behind port 2 (MPS 128) reads from the device behind port
       7 (MPS 512), 32 reads at a time, or 24 of 200 bytes to stay within
       port 7's completion credits. Port 7's device holds the reads until
       all are in its port's table, then answers each with one completion,
       and the completions reach the block back to back at the Gen3 x4 rate.
       At RCB 128 the reads are of 136 and 140 bytes at 7Ch, 144 bytes at
       74h, a mix with unaligned Lower Addresses, most of which split into
       a short piece, one of 128 bytes and a short piece, and 136 bytes at
       7Ch alternating with reads of 4 bytes. At RCB 64 they are of 136 and
       200 bytes at 7Ch and a mix. Every read completes with its data, the
       pieces reach port 2 in the order sent with the Length, Lower Address
       and Byte Count of the splitting rule, port 7's partner gets back
       exactly its credits, and no ERR_STATUS or discard counter of any port
       changes
     - Passes (seed 1, 27,832 cycles)
   * - ``err_fatal_32h``
     - A message with code 32h from port 3's device, with CONTAIN_ENABLE 0,
       sets ERR_MSG_FATAL alone in ERR_STATUS without a logged header, and
       the same message from port 6 with CONTAIN_ENABLE at its reset value
       contains the port
     - Exists
   * - ``split_stream_link_rate``
     - Port 7 at MPS 512 sends streams of 30 writes back to back toward port
       2 at MPS 128, both links at Gen3 x4, one write to each block of 4 KB
       (2 KB with a three-DW header): 136 bytes at offset 7Ch with a four-DW
       header, 136, 140 and 160 bytes at 7Ch with a three-DW header, and
       140 bytes at 78h and 144 bytes at 74h with a four-DW header. Each
       stream is sent four times, starting once at each value of the cycle
       count modulo 4. Port 7's partner sends its UpdateFC DLLPs only once in
       4,096 cycles, and each stream must reach port 7 within 2% of its link
       time.
       Every write must arrive as three pieces whose Length, address and
       byte enables follow the splitting rule, in address order and with its
       own bytes, and nothing else may reach port 2. ERR_STATUS,
       HDR_LOG_STATUS and the discard counters of ports 2 and 7 must stay 0,
       and port 7's partner must get back exactly the credits it used
     - Passes (seeds 1 to 3, 40,402 cycles). On the split path before the
       splitter planned the first piece from the header beat, it failed at
       seed 1 in the first run of every stream, where
       ``a_skid_takes_every_beat`` fired. With the assertion's stop ignored,
       the eighth write of the first stream never reached port 2 and later
       pieces carried wrong bytes, and in the 160-byte stream write 19 was
       lost without an error or a discard and port 7's partner stayed 1
       header and 10 data credits short
   * - ``hold_dllp_split_writes``
     - Ports 7 (MPS 512) and 2 (MPS 128) at Gen3 x4 in DL_Active. Port 7's
       partner sends 64 UpdateFC-P DLLPs back to back, each repeating the
       posted limit it has granted, and right behind them 30 writes of 140
       bytes with a three-DW header at 7Ch of successive 4 KB blocks of port
       2's memory window. The physical layer must hold at least 126.4 bytes
       (64 x 2.256 less 18 for the start of the run and the turn to the
       writes). The checks of
       ``split_stream_link_rate`` apply to the writes, each in pieces of 4,
       128 and 8 bytes
     - Exists
   * - ``hold_cpl_split_writes``
     - As ``hold_dllp_split_writes``, with 300 UR completions without data
       ahead of the writes instead of the DLLPs, which must build a hold of
       at least 135.6 bytes (300 x 0.512 less 18). They
       carry the requester ID of port 2's device and tags that match no
       entry of port 7's forwarded-request table. Each must reach port 2
       once, unchanged and in the order sent, its device must see 300
       unexpected completions, and no ERR_STATUS or discard counter may
       change
     - Exists
   * - ``hold_overflow_split_writes``
     - As ``hold_dllp_split_writes`` with 200 DLLPs, so that the hold passes
       384 bytes while a write is on the link. The physical layer must lose
       a TLP and retrain, the partner must receive a Nak and replay, and
       every write must still reach port 2 once in its pieces with its data
       and in address order. Port 7 must show ERR_BAD_TLP alone in
       ERR_STATUS with Correctable Error Detected set, and no discard counter
       of ports 2 and 7 may change
     - Exists

Cover points of the top level:

* Each ingress check outcome, each message group, each AXI burst type to each
  target kind, each row of the response summary
* Each reset kind alone, in mid-traffic, and with an access in the first cycle
  after it ends
* Each error class raised, each containment step entered, containment of two
  ports at once, containment during a port reset
* Each credit class exhausted at a partner, a claim raised, a credit stall
* Each MPS and RCB combination splitting writes and completions
* RO, IDO and relaxed completions seen passing, and a strict TLP held
* Each of the 56 peer pairs carrying traffic
* A tag generation wrapping, the read buffer full, a timeout for several
  prescale values, a completion and a timeout in the same cycle

Coverage (coverage)
-------------------

``make coverage`` builds every bench again with Verilator's line and user
coverage, in ``build/coverage`` so that ``make test`` is unchanged, runs each
bench's CI tests there (for the top bench, its CI subset) and merges their
databases with ``verilator_coverage``. ``dv/coverage/report.sh`` then reads
the merged database and gives line and branch coverage of the files under
``rtl/`` against the target of 90%, and the hits of every cover property.

Verilator counts each statement block as a line and each arm of an ``if``,
``case`` or conditional operator as a branch, once per instance. The report
adds the counts of each source location over all instances and tests, so a
line is covered when any instance runs it. A module that no bench instantiates
has no points and does not appear. Exclusions are listed in
``dv/coverage/exclude.tsv`` as a file, the text of the excluded line (or ``*``
for the whole file) and the reason. An exclusion without a reason fails the
run. The uncovered points are written to ``build/coverage/uncovered.txt``.

The run fails when lines or branches fall below 90% or a cover property is
never hit.

Cover properties sit in the bound checkers. The table gives those that record
cover points of this plan.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Cover property
   * - Each FIFO full and empty with a transfer in the same cycle
     - ``c_full_pop``, ``c_empty_push`` (``wk_fifo_chk``)
   * - The scrub race in both orders
     - ``c_write_back``, ``c_write_back_cancelled`` (``wk_ecc_ram_chk``)
   * - A kept double-bit word scrubbed again, and one found with every entry
       taken
     - ``c_dbe_not_reported_again``, ``c_dbe_words_full`` (``wk_ecc_ram_chk``)
   * - A replay, a halted link, a nullified TLP
     - ``c_replay``, ``c_halted``, ``c_nullify`` (``wk_dll_chk``)
   * - A cell packed full, a packed cell sealed by a grant in the commit cycle,
       a flush that converts or discards
     - ``c_cell_packed_full``, ``c_sealed_by_grant``, ``c_flush_converts``,
       ``c_flush_discards`` (``wk_voq_chk``)
   * - Each of the 56 peer pairs carrying traffic
     - ``c_peer_pair`` (``wk_sched_cover``), one property per pair in a
       generate loop, which Verilator counts as a single point
   * - Each containment step entered, containment of two ports at once,
       containment of a port whose link is down
     - ``c_step_flush``, ``c_step_reasm``, ``c_step_tags``, ``c_step_answer``,
       ``c_step_msi``, ``c_two_ports``, ``c_link_down`` (``wk_contain_cover``)
   * - A completion and a timeout in the same cycle
     - ``c_cpl_with_timeout``, ``c_cpl_with_own_timeout``
       (``wk_cpl_tracker_cover``)

The other cover points of this plan have no cover property yet.

.. list-table:: Last coverage run
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Result
   * - Tests run
     - The CI tests of every unit bench and the 45 CI tests of the top bench,
       seed 1, all passing
   * - RTL lines
     - 1,339 of 1,386 (96.6%), no exclusion
   * - RTL branches
     - 2,272 of 2,314 (98.2%), no exclusion
   * - Cover points
     - 20 of 22 hit, never ``c_cpl_with_timeout`` or ``c_cpl_with_own_timeout``

The unit benches alone give 1,314 of 1,346 lines (97.6%) and 2,221 of 2,268
branches (97.9%). The run was made on the RTL before the last merges. No top
test brings a completion and a timeout into the same cycle, so the two tracker
cover properties were never hit there. The tracker bench binds them since, and
a coverage build of that bench alone hits ``c_cpl_with_timeout`` 5,011 times
and ``c_cpl_with_own_timeout`` 27 times, all in the tests ``random`` and
``reset_mid``.

Mutants (mutants)
-----------------

The mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv``
is a one-line fault in the RTL, drawn once by ``dv/mutants/draw.sh`` from a
fixed list of operators, and names the unit test that must catch it. The
faults never enter the design. ``make mutants`` copies the repository once,
builds every bench named in the table there without the fault and runs the
named tests on it, then copies the repository again for each row, changes the
one line in the copy and runs the named test there. ``MUTANT_IDS`` selects
rows. The line is found by its old text, nearest the drawn line number,
because other edits move it. A row whose old text is gone is reported as
``line-gone``. Where the old text occurs more than once in its file, a moved
line could be taken for another, so such a row fails as ``ambiguous`` until
its line number in the table is brought up to date.

A mutant is killed when its test fails, including by the bench's cycle
watchdog. A build error, a wall-clock time-out, a test that fails without the
mutant, or a missing bench or test fails the run instead. A surviving mutant
gets a new test, or an equivalence proof with eqy or mcy, and at most two are
waived in ``dv/mutants/waivers.tsv``, each with its reason. Rows leave the
table only when they no longer build or their line is gone, and later draws
only add rows.

Every row is a make job of its own, so rows run in parallel up to the ``-j``
of make, each with one compile job. A row starts from a copy of the unmutated
objects of its bench and compiles only the generated files that differ. The
mutant builds are verilated with ``--output-groups 0``, so that each file is
compiled on its own, and with ``-fno-dfg``, because the dataflow optimizer
renumbers its temporaries after most faults, which changes the root header and
recompiles every file. They are compiled with ``-O0``, because each runs one
short test, and ``MUTANT_OPT=-O1`` restores optimization for a test whose
mutant only ends at the bench's cycle watchdog.

The result column of the table holds the outcome of the last run of each
row. The prim rows m03, m04 and m31 first survived because the prim bench
could pass a test at time 0 before it ran, and m20 survived because its line
had moved and the runner took the other line with the same text. After both
faults were corrected the four rows were run again and killed, m20 by the host
bench's cycle watchdog. m29 was run again after its file changed.

.. list-table:: Last full run of the table, two make jobs, on a machine shared with other builds
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Killed
     - Waived
     - CPU time
   * - 26 rows of ten unit benches, with their ten unmutated builds (the
       CPU time is that of the first run, before four rows were run again)
     - 25
     - 1 (m12)
     - 1,627 s
   * - 4 rows of switch_out, with its unmutated build
     - 3
     - 1 (m19)
     - 457 s

Known issues
------------

Failing tests, missed targets and features not yet built are kept in the known
issues of the README. Several tests of this plan wait for features that are not
built. In ``make link-util`` every TLP size and the three mixes meet the 95%
target on every link, and 12-byte reads with alternating RO miss it (44.5% on
the worst link).
