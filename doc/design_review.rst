Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, working from the requirements and the plan alone. They worked concrete
cases through the plan and reported only faults they could show. A second
review of the revised plan added six cases, a review of the changed plan five
more, and a review of the third change seven more. Each fault is listed below
with its failing case, its severity, the fix that was adopted and the tests or
runs that cover it. Tests are named by bench and test as their bench's make
fragment lists them (see the `Test plan <test_plan.rst>`_), each with the
result of its last run. A top test is given as passing only while the top
bench's make fragment lists it among the tests that CI runs, and a failing
test is listed there with its exact failure lines as a known miss and in the
known issues. A test that is built but has no result on the current design yet
is marked "not run", and one that is planned but does not exist is marked "not
built yet". From the second review on, the last column also says whether the
rule is built in the RTL.

Serious findings
----------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With ACKD_SEQ at 9, TLP 10 arrives corrupted and the partner answers
       Nak 9. Treating every sequence number outside the unacknowledged range
       as a protocol error contained the port on an ordinary Nak, and on a
       repeated Ack after a timer replay
     - Serious
     - ACKD_SEQ is a valid Ack or Nak number. Ack(ACKD_SEQ) does nothing and
       Nak(ACKD_SEQ) replays everything
     - ``make model`` (``wk_acknak``, passes). dll bench, test ``nak_ackd_seq``
       (passes) and test ``ack_repeat`` (passes)
   * - Output 3 has 64 PD and inputs 0 and 1 each start a 512-byte write. Both
       reservations take all credits, each continuation cell then lacks
       credits, neither write completes and no credit ever returns
     - Serious
     - Continuation cells skip the credit test in head selection, weight and
       revalidation
     - voq bench, test ``continuation_credits`` (passes). sched bench, test
       ``reservation``, whose model grants continuation cells without a credit
       test (passes). top bench, test ``continuation_credits`` (passes)
   * - Input 0 holds one cell in VOQ (0,0) and one in (0,1). A stale weight
       lets matching t grant (0,0) again after t-1 did, revalidation drops it,
       and two cells take three timeslots, which pushes occupancy far past the
       target at 0.9 load
     - Serious
     - Weights count cells not yet granted. Stage B and revalidation subtract
       every grant issued after their snapshot
     - sched bench, test ``stale_regrant`` (passes). ``make sched-perf``
       occupancy runs (occupancy met for both patterns, the uniform matched
       weight target missed and listed in the known issues)
   * - Eight ports stream 16-byte TLPs. With one TLP per cell, each output
       moves one cell per four cycles while the link needs 2.34 cycles per TLP,
       so links run 58% busy, or 49% for three-DW reads
     - Serious
     - Whole TLPs of four beats or fewer share a cell under the packing rules.
       Two-cell TLPs of 65 to 73 bytes were estimated at about 92%, which the
       two-cell grants of the second review then raised
     - voq bench, test ``pack_rules`` (passes). ``make link-util``, runs
       ``link_util`` (16 to 128-byte TLPs 100% on the worst link) and
       ``link_util_mixed`` (68-byte TLPs 95.9%), both meeting the target
   * - A 16 KB read buffer allocated at issue holds four 4096-byte reads, not
       64
     - Serious
     - The oldest read of each AXI ID streams to R. Only a read queued behind
       another of the same ID reserves buffer space
     - host bench, test ``rd_many`` (passes) and test ``rd_buffer`` (passes).
       top bench, test ``cpu_read_buffer`` (passes)
   * - AR stalls while devices keep DMA reads outstanding. One-cell reads
       fill output 8's pool, all weights toward output 8 drop to zero, and a
       later DMA write and its MSI wait behind them
     - Serious
     - Output 8 has a credit ledger with posted, non-posted and completion
       quotas of its pool, kept in cells that sum to the pool. Each TLP
       reserves all its cells with its first cell
     - host bench, test ``in_ar_stall`` (passes). switch_out bench, tests
       ``host_order`` and ``host_quota`` (pass). top bench, tests
       ``host_read_stall`` and ``host_quota`` (pass). Every switch_out test
       also checks that the output 8 quotas return to their initial values
       when idle
   * - Eight devices stream DMA reads, so read completions always have a beat
       ready at the host input, and a CPU write never gets in. The AXI
       subordinate hangs
     - Serious
     - Round robin per TLP among CPU requests, read completions and MSIs,
       each with its own share of the host input store
     - host bench, test ``host_arbitration`` (not built yet). top bench, test
       ``host_arbitration`` (fails at its own bound of 6,000 cycles per
       round trip, by 20 cycles, listed in the README known issues)
   * - A 512-byte write at input 1 needs 32 PD and input 2 streams 64-byte
       writes needing 4 PD, while the partner returns 4 PD per UpdateFC. Input
       2 always fits and input 1 never does, until its posted pool fills and
       its host traffic stops
     - Serious
     - A head blocked on credits for CLAIM_WAIT timeslots claims the class at
       that output, and only the claimant may then reserve it
     - voq bench, test ``claim`` (passes). switch_out bench, test ``ledger``,
       which checks the claim hand-over at the egress (passes). top bench, test
       ``claim_starvation`` (passes)
   * - Read A with tag 0 times out, read B of the same shape takes tag 0, and
       A's late completion matches every field, so B returns stale data. A
       timed-out request still queued toward its port was also sent later
     - Serious
     - An 8-bit tag field with a 2-bit generation advanced at each timeout or
       containment end. A request that times out in the host input is
       discarded there and counted
     - tracker bench, test ``late_cpl_reuse`` (passes). host bench, test
       ``timeout`` (passes). top bench, tests ``timeout`` and
       ``timeout_cfg_credits`` (pass). A request that times out while queued
       at input 8 stays in the store, crosses with the kill flag and is
       dropped at its output (see the departure check in Review of the
       change)
   * - A double-bit error in a cell read raised no flag on the crossbar, so
       output 6 released the TLP and the data link layer gave it a good LCRC.
       A double-bit error in a link memory made the flush of a contained input
       leak, hang or free cells twice
     - Serious
     - An uncorrectable flag per beat on the crossbar, discard at reassembly,
       nullify on the link once transmission has started, and
       reinitialization of a contained input instead of a walk of its links.
       Input 8, which is never contained, reinitializes itself once its
       started TLPs have crossed, and the tracker ends the requests that were
       queued in it
     - prim bench, test ``ecc_ram_errors`` (passes). dll bench, test
       ``replay_dbe`` (passes) and test ``egress_nullify`` (passes). voq bench,
       test ``dbe_uerr`` (passes), tests ``dbe_bank0_beats`` and
       ``dbe_bank1_beats`` (pass), test ``reinit`` (passes) and tests
       ``host_reinit_link``, ``host_reinit_desc``, ``host_reinit_free`` and
       ``two_cell_host_reinit`` (pass). tracker bench, test ``purge_queued``
       (passes). switch_out
       bench, test ``pool_dbe`` (passes) and test ``discard`` (passes). top
       bench, test ``ecc_double`` (passes), test
       ``ecc_pool_scrub_one`` (passes) for a pool
       word that the scrubber finds first, test ``ecc_scrub_host_queue``
       (passes) for input 8 and test ``ecc_dma_buffer`` (passes) for the DMA
       read-data buffer
   * - A 512-byte write queued at input 2 reserves PH 1 toward port 5, then
       port 5's MPS drops to 128 and the egress splits it into four TLPs that
       need PH 4. The reverse change leaks three PH for good
     - Serious
     - Since the reviews of the changed plan, a TLP larger than the egress MPS
       is split as it enters the store with the MPS and RCB in force then, and
       the egress drops, counts and refunds a TLP above its current MPS.
       Software quiesces a port before lowering its MPS
     - voq bench, tests ``mps_change``, ``head_split`` and
       ``split_completion`` (pass). switch_out bench, test ``mps_discard``
       (passes). top bench, test ``mps_change`` (passes)
   * - A host read queued in VOQ (8,p) became a UR completion and was also
       ended by the tracker, so the UR later completed the tag's next user. A
       peer read converted after 37 posted writes kept stamp 37 in VOQ (i,i),
       which carries no posted traffic, and waited indefinitely
     - Serious
     - Host requests to the port are discarded at input 8 and answered only by
       the tracker. Converted UR completions are re-stamped in VOQ (i,i) and
       return non-posted credits
     - voq bench, test ``flush_ur`` (passes) and test ``host_admit_rate``
       (passes). tracker bench, test ``contain_ends_port`` (passes). top bench,
       test ``contain_host_read`` (passes)

Minor findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The largest TLP (4 DW header, 512 bytes of payload, digest) is 532
       bytes and takes 9 cells, not 8
     - Minor
     - Credit and pool sizing use 9 cells
     - ingress bench, test ``credits`` (passes) and test ``overflow`` (passes).
       voq bench, test ``reject_release`` (passes)
   * - A completion and a timeout one cycle apart, in different pipeline
       stages, could both answer one request
     - Minor
     - Matching and expiry commit in one stage that rechecks the voted tag
       state
     - tracker bench, test ``cpl_timeout_same_cycle`` (passes) and test
       ``cpl_timeout_adjacent`` (passes). top bench, test ``timeout_race``
       (passes), which sweeps the completion across the timeout in steps of
       6 cycles. The last coverage run shows that no top test brought a
       completion and a timeout into the same cycle
   * - Unacknowledged TLPs thrown away at link down were not counted
     - Minor
     - They are counted in DISCARD_REPLAY
     - dll bench, test ``link_down_replay`` (passes). top bench, test
       ``link_down_mid`` (passes), with DISCARD_REPLAY checked against the
       reference model's count of unacknowledged TLPs at each entry to
       DL_Inactive, and tests ``replay_discard_link_down`` and
       ``replay_discard_contain``, which check the count exactly (pass)
   * - Non-posted requests already released at output p when p is contained
       were dropped without a completion
     - Minor
     - First documented and counted. Since the second review they are
       answered from the forwarded-request table. An output whose link takes
       no packet cannot hold the containment, because every step of the
       sequence has a bound and the reassembly step is forced before it ends
     - top bench, tests ``contain_peer_table`` (passes) and
       ``contain_peer_released`` (passes). contain bench, tests ``bound_steps`` and ``two_ports_stuck``
       (pass). ``make formal``, proofs ``contain_seq/bounds`` and
       ``contain_seq/turns`` (pass)
   * - One-beat TLPs arriving every cycle oversubscribed the one-port queue
       memories of the host input
     - Minor
     - The host input admits at most one new TLP every two cycles
     - voq bench, test ``host_admit_rate`` (passes), with the admission rate
       asserted in ``wk_voq_chk`` and ``wk_host_bridge_chk`` throughout the voq
       and host benches
   * - A scheduler iteration took about 2.6 ns at the slow corner
     - Minor
     - The keep test is the sign of one signed carry-save sum, about 1.8 ns
     - ``make synth SYNTH_TOP=wk_sched``, no failing setup path before
       placement (+636 ps worst). A pre-placement estimate of each scheduler
       module at the slow corner is given in the Crossbar scheduler chapter
       (Measured results)
   * - A prescaled time base can expire a request up to one tick late
     - Minor
     - Stamps round up, and the bound is the timeout plus one tick plus 64
       cycles, defined as one sweep
     - tracker bench, test ``timeout_bound`` (passes)
   * - FIXED and WRAP AXI read bursts were treated as incrementing
     - Minor
     - FIXED gives one request per beat, WRAP reads its container and returns
       it in wrap order
     - host bench, test ``fixed_wrap`` (passes). top bench, test ``fixed_wrap``
       (passes)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A cell holds a completion with RO set followed by a completion
       without it. The cell leaves under the first completion's relaxation,
       and the second one passes an earlier posted write
     - Serious
     - A cell uses an ordering relaxation only when every TLP in it qualifies.
       Otherwise it waits until all earlier posted TLPs have left
     - Built. A small TLP is packed only with TLPs of the same relaxation (Cell
       switching, Packing). voq bench, test ``pack_relaxation`` (passes). top
       bench, test ``packed_relaxation`` (passes)
   * - Port 1 runs MPS 128 and advertises PH 1 and PD 8. A 512-byte write from
       port 0 needs PH 4 and PD 32 at once, more than port 1 will ever grant,
       so it waits indefinitely
     - Serious
     - A TLP larger than the egress MPS is split at its VOQ head before
       reservation. Each piece reserves its own credits and is released as a
       separate TLP
     - Built, replaced by splitting on entry (see Review of the change). voq
       bench, tests ``head_split`` and ``split_write`` (pass). top bench, test
       ``mps_split_credits`` (passes)
   * - An instrument stops returning posted credits. CPU writes toward it
       fill the host input and the AXI subordinate stops for all ports
     - Serious
     - STALL_LIMIT raises ERR_CREDIT_STALL for a head that waited that long.
       Its containment, enabled at reset, contains the port and flushes the
       TLPs queued toward it
     - Built. ``wk_voq`` pulses ``stall_event`` after STALL_LIMIT timeslots
       (Cell switching, Claims and credit stalls) and ``wk_contain`` raises
       ERR_CREDIT_STALL from it (Containment unit, Error recording). voq bench,
       test ``credit_stall`` (passes). contain bench, test
       ``credit_stall_contain`` (passes). top bench, test ``credit_stall`` (passes)
   * - A DMA read at output 8 waits for AR, and released TLPs leave output 8 in
       release order, so posted writes from all ports stop behind it
     - Serious
     - Output 8 keeps one release queue per class. Posted TLPs may pass the
       others, and reads and completions wait only for the earlier posted TLPs
       of their input
     - Built, as the Crossbar and reassembly chapter (Output 8, Release
       queues) describes. switch_out bench, test ``host_order`` (passes).
       host bench, tests ``in_ar_stall`` and ``r_stall`` (pass). top bench,
       tests ``host_read_stall`` and ``host_r_stall`` (pass)
   * - Containment drops a peer read that was already released at output p or
       transmitted, and the requester never gets a completion
     - Serious
     - A table of 32 forwarded peer non-posted requests per port, cleared when
       the final completion leaves input p, with its free entries a credit
       class so new requests wait while it is full. Containment and port reset
       answer each entry with a UR completion. This reverses the plan, which
       left such requests to the peer's timeout
     - Built. peer_table bench, tests ``fill``, ``age``, ``answer``,
       ``random`` and ``reset`` (pass). contain bench, all tests (pass), with
       the answer step and the input half of the blocked state asserted in
       ``wk_contain_chk``. top bench, tests ``contain_peer_table``,
       ``contain_peer_sent``, ``contain_peer_released``,
       ``contain_peer_half``, ``contain_cpl_held``, ``contain_cpl_race``,
       ``contain_two_held`` and ``contain_link_down_egress`` (pass), each
       checking exactly one answer per peer read. ``link_down_mid`` (passes)
       and ``reset_port_kept`` (passes) check the same answers at a port
       reset
   * - Alternating 76-byte and 16-byte TLPs keep an egress link near 87% busy,
       below the 95% target
     - Serious
     - Adopted rule: one grant may move two cells of a VOQ over two crossbar
       lanes, with credits and pool cells reserved for both
     - Built. A grant moves the next cell of the same TLP, or the first cell
       of the unit behind a head with one cell left when that unit is eligible
       and its credits fit with the first cell's. A one-cell unit behind is
       not offered from a queue deeper than three units (known issues). voq
       bench, tests ``two_cell_throughput``, ``two_cell_next_throughput``,
       ``two_cell_next_credits``, ``two_cell_next_order``,
       ``two_cell_next_posted`` and ``two_cell_pack_random`` (pass).
       switch_out bench, tests ``two_cell``, ``two_cell_contain`` and
       ``two_cell_ledger`` (pass), whose second cells may start a TLP. sched
       bench, tests ``two_cell_tlp``, ``two_cell_next``, ``two_cell_stays``,
       ``two_cell_weights`` and ``two_cell_mix`` (pass). ``make link-util``:
       the three mixes pass (99.8%, 100% and 95.9% on the worst link),
       16-byte TLPs 100%, and 12-byte reads with alternating RO miss at 44.3%
       (listed in the known issues)

Review of the change
--------------------

One reviewer read the changed plan (two-cell grants, splitting on entry, the
forwarded-request table, the output 8 quotas, write-through replay, memory
initialization, and the scheduler's retention and fill). The last row is a
failure of the top bench that memory initialization in the changed plan
answers.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 512-byte write at address 4 mod 128 splits into five pieces. Returned
       as the pieces' own credits they give back PH 5 and PD 33 for the PH 1 and
       PD 32 consumed, so the partner's limit creeps up until a legal burst
       overruns its pool and an acknowledged TLP is lost
     - Serious
     - The pieces return exactly the credits the original consumed, all with
       its last piece. PD and CPLD are advertised at 320, so the worst split
       (205 cells) fits the 216-cell pools
     - Built. voq bench, tests ``split_write`` and ``split_credit_burst``
       (pass), with ``wk_voq_split_chk`` asserting that returned credits equal
       consumed credits for every split TLP that ends good in every bench
       that holds the VOQ
   * - With 31 table entries in use, two grants in flight each move a cell
       packed with four peer reads. Entries written on arrival meet up to 47
       requests with 32 entries
     - Serious
     - Free entries are a credit class of the output, reserved at revalidation
       with the header credits and counted by the packing rule
     - Built. peer_table bench, tests ``fill`` and ``random`` (pass), where
       the free count is net of reservations and requests arrive on both
       lanes, with ``wk_peer_table_chk`` asserting that the table never
       overflows in every bench that holds it. A cell holds at most four
       requests, so the packing rule needs no change. top bench, test
       ``peer_table_full`` (passes)
   * - A final completion clears its entry on arrival in input p, containment
       then discards it inside input p, and the request is never answered. A
       device in function-level reset drops 32 peer reads and their entries
       block every later peer read to the port
     - Serious
     - An entry is freed when its final completion leaves input p across the
       crossbar. Entries older than a programmable limit on the tracker's time
       base are freed and logged
     - Built, with the limit in PEER_AGE_LIMIT and the aged entries in
       PEER_AGED and PEER_AGED_LAST. peer_table bench, tests ``answer`` and
       ``age`` (pass). cfg bench (passes) for the registers. top bench, test
       ``contain_cpl_held`` and ``peer_age`` (pass). A final completion of
       more than one cell frees its entry only when its last cell has crossed
       (peer_table bench, test ``long_cut``, passes)
   * - A configuration write reaches its sub-queue head with its tag live,
       waits for credits past its timeout, the CPU gets an error, and the write
       later goes out
     - Serious
     - Input 8 checks the tag of every host request as its cell crosses. The
       tracker decides in its commit stage, where an end in the same cycle
       wins, and marks the tag departed. An ended request crosses with a kill
       flag, and the output drops it, returns its credits and cells and counts
       it in HOST_DISCARDS. A request whose tag ends while it still waits in
       the host bridge's output register never enters input 8 and is counted
       in HOST_DISCARDS there
     - Built. tracker bench, tests ``depart_expiry_same_cycle``,
       ``depart_then_timeout`` and ``random`` (pass). voq bench, test
       ``depart_kill`` (passes). switch_out bench, test ``kill`` (passes).
       host bench, test ``timeout`` (passes), which checks the drop in the
       output register. top bench, tests ``timeout_cfg_credits`` and
       ``timeout_departure`` (pass).
       The top test returns the credit in steps of 5 cycles around the expiry
       and sees both outcomes, but cannot show from the ports that one trial
       departs in the expiry cycle itself, which only the tracker bench shows
   * - Drawing each retention iteration over the unmarked ports puts rank,
       pair, weight select, compares, sum and marks into one cycle, twice in
       series in A3, which may not meet 384 MHz
     - Serious
     - The draw over the unmarked ports is kept, now weighted (see the weighted
       draw below), with its comparisons prepared in A0. Iterations 1 to 3 run
       in A1 to A3 and iteration 4 in B0, so the scheduler stays two timeslots
       deep
     - ``make synth SYNTH_TOP=wk_sched``: no failing setup path, worst slack
       +636 ps before placement, +715 ps on the A1 to A3 iteration
       path. ``make sched-perf`` variants ``planned``, ``uniform-draw`` and
       ``independent``
   * - After power-up an SRAM word holds any pattern, and a reset does not
       change it. The first scrub or functional read of a word that was never
       written can find a double-bit error that no upset caused, and in the
       top bench port 1 was contained with no error injected
     - Serious
     - After the block reset every SRAM word is written once with valid check
       bits, all memories in parallel, before its unit accepts traffic and
       before the scrubber's first request. No AXI channel accepts a transfer
       and every link is treated as down until initialization ends
     - Built. prim bench, test ``ecc_ram_init`` (passes), which fills a RAM
       with single-bit and double-bit errors, resets it and finds none in a
       read and a scrub of every word. top bench, test ``init_scrub``
       (passes), which checks that sampled memories hold both ones and zeros in
       the first reset and then scrubs every word of every RAM, test
       ``reset_first_access`` (passes) for the first access after reset, and
       test ``reset_block_kept`` (passes), which checks that no AXI channel
       or link is served before initialization can have ended

Review of the third change
--------------------------

One reviewer read the plan after the scheduler's weighted retention draws,
stage A's weights, the second short-cell read at each reassembly output and
the concurrent DMA read path with its epochs were added. It found seven
cases.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Ports 1 and 2 read on ARIDs 17 and 18 and the memory interleaves their
       R beats. Input 8 takes one whole completion at a time, so holding
       RREADY until one read's completion is whole stops R for every port
     - Serious
     - A 16 KB SECDED DMA read-data buffer, whose space each read reserves
       when it issues on AR, takes every R beat by its ARID and hands input 8
       whole completions in each port's request order. RREADY stays high
     - Built. host bench, tests ``in_interleave``, ``in_reorder`` and
       ``in_error_one`` (pass), with the bound checker's ``a_rready``. top
       bench, test ``dma_read_interleave`` (passes), with R busy 71.6% of the
       cycles for eight 4 KB reads at once (``make test-top``)
   * - Port 3 has two reads outstanding on ARID 19 when its link goes down. The
       endpoint returns and reuses tag 0, and the old read's data arrives
       first on ARID 19 and completes the new read
     - Serious
     - Each input has an epoch. The rising edge of ``blocked`` of port p makes
       every read and write of input p outstanding on the manager stale. Their
       R beats and B responses are consumed without completions and counted
       in HOST_STALE, and reads still queued in the bridge and completions
       built but not yet sent are dropped. Each waiting read and completion
       carries its own stale mark, so any number of closures is handled
     - Built. host bench, tests ``in_stale_contain``, ``in_stale_reset``,
       ``in_stale_random``, ``in_stale_wrap`` and ``in_stale_held`` (pass).
       top bench, tests ``dma_stale_link_down`` and ``dma_stale_contain``
       (pass), and HOST_STALE checked against the reference model's range at
       the end of every top test
   * - A 128-byte completion at MPS 128 takes three cells, and input 8 takes
       one cell per timeslot, so inbound read data cannot exceed about
       4.1 GB/s (minor)
     - Minor
     - The interface specification states the rate (4.1, 4.9 and 5.5 GB/s at
       MPS 128, 256 and 512), and the buffer and the 32 read slots are sized
       to it across the host memory latency given there
     - Derived, not measured in the block. host bench, test
       ``in_interleave`` (``make test-host``): R busy 4,096 of 5,279 cycles
       with 4 KB reads at a latency of 300 to 500 cycles, with input 8 taking
       a beat every cycle
   * - Every VOQ holds one cell. Every input requests the output that comes
       first in the permutation, that output grants one input, and M(t) ends
       with four edges
     - Serious
     - Both sides break ties by d(i, j) = (position of j in the permutation -
       i) mod 9, smallest first, so a full tie draws exactly the permutation's
       matching
     - Built. sched bench, test ``full_tie`` (passes), and every iteration's
       draw compared with the reference model in every sched test (pass).
       ``make sched-perf`` (see the Crossbar scheduler chapter)
   * - The edges of a drawn matching share no row or column, so the
       heavier-than bits of the retention test need comparisons across rows
       and columns after the grant, in series with the request and grant
       reductions, which breaks the budget of one draw and one sum in A1 to A3
     - Serious
     - Stage A saturates its weights at 7, which leaves the uniform figures of
       the model unchanged and costs 0.02 of diagonal occupancy ratio. The
       request and grant select bits of difference codes prepared in A0, and
       the retention test compares the 3-bit weights of the drawn edges, which
       is about as deep as selecting prepared bits
     - Built. ``make synth SYNTH_TOP=wk_sched``: A1 to A3 iteration path
       +715 ps, no failing path before placement. ``make sched-perf``
       variants ``bits-10`` and ``bits-2`` against ``wk_sched``. sched bench,
       test ``saturation`` (passes)
   * - Stage A of M(t) plus its merge takes six cycles against the four-cycle
       period, so moving stage A's window later collides with the next
       matching's A0
     - Serious
     - The window stays. Iterations 2 to 4 take one cell off the edges of the
       merged S(t-1) that B1 registers, selecting between code bits prepared
       in A0 for both outcomes. Iteration 1 takes one cell off M(t-1) rather
       than off S(t-2) again, which measured better in the model
     - Built. ``make sched-perf`` and its variants ``weighted-again``,
       ``weighted-merged`` and ``wk_sched``. sched bench, test
       ``emptied_edge`` (passes). The uniform weight target is still missed
       (known issues)
   * - A stream of short cells with one reserved scrub cycle of pool bank 0
       in every 16 timeslots keeps the link 94% busy
     - Minor
     - A root-port output reads a second short cell in the scrub cycle of
       bank 0 and leaves that cycle to the scrubber whenever a scrub request
       of the bank waits, which is once in 256 timeslots at the scrubber's
       pace and never less often than once in 64 timeslots when it asks
     - switch_out bench, test ``short_cells`` (passes). ``make link-util``

Receive stream and the link
---------------------------

A later finding showed that the receive stream, which starts every packet on
a beat, is slower than a Gen3 x4 link for DLLPs and 12-byte TLPs, while the
physical layer cannot hold its partner back.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Port 7's partner sends 64 UpdateFC-P DLLPs and then 30 writes of 140
       bytes at 7Ch toward port 2 at MPS 128. The physical layer presents the
       writes one beat per cycle to catch up, each write needs 15 cycles of
       the split path for its 10 beats, and the 8-beat skid queue of input 7
       overflows during the third write, so a piece leaves with wrong bytes
       under a good LCRC. A run of 300 completions without data does the same
     - Serious
     - The interface specification bounds the physical layer's hold at 384
       bytes and states that a packet past it is lost and the link retrains,
       so that the partner's replay recovers it. The skid queue holds 32
       beats, ten more than the count of the write path's cycles behind a
       full hold
     - Built. top bench, tests ``hold_dllp_split_writes``,
       ``hold_cpl_split_writes`` and ``hold_overflow_split_writes`` (pass).
       voq bench, tests ``hold_dllp_split``, ``hold_short_split`` and
       ``hold_split_sweep`` (pass, and fail with a skid queue of 8 beats).
       dll bench, tests ``rx_hold_catch_up`` and ``rx_hold_overflow``
       (pass)
